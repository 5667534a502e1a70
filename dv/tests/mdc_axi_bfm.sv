// ============================================================================
// mdc_axi_bfm.sv : AXI4 bus-functional master of one port
// ============================================================================

module mdc_axi_bfm
  import mdc_ref_pkg::*;
#(
    parameter int PORT       = 0,
    parameter int DATA_BYTES = 16
) (
    input  logic                    clk,
    input  logic                    rst_n,
    output logic [             5:0] awid,
    output logic [            31:0] awaddr,
    output logic [             7:0] awlen,
    output logic [             2:0] awsize,
    output logic [             1:0] awburst,
    output logic                    awlock,
    output logic [             3:0] awcache,
    output logic [             2:0] awprot,
    output logic [             3:0] awqos,
    output logic                    awvalid,
    input  logic                    awready,
    output logic [8*DATA_BYTES-1:0] wdata,
    output logic [  DATA_BYTES-1:0] wstrb,
    output logic                    wlast,
    output logic                    wvalid,
    input  logic                    wready,
    input  logic [             5:0] bid,
    input  logic [             1:0] bresp,
    input  logic                    bvalid,
    output logic                    bready,
    output logic [             5:0] arid,
    output logic [            31:0] araddr,
    output logic [             7:0] arlen,
    output logic [             2:0] arsize,
    output logic [             1:0] arburst,
    output logic                    arlock,
    output logic [             3:0] arcache,
    output logic [             2:0] arprot,
    output logic [             3:0] arqos,
    output logic                    arvalid,
    input  logic                    arready,
    input  logic [             5:0] rid,
    input  logic [8*DATA_BYTES-1:0] rdata,
    input  logic [             1:0] rresp,
    input  logic                    rlast,
    input  logic                    rvalid,
    output logic                    rready
);

  mdc_axi_agent port_agent;
  mdc_axi_txn   cur_aw;
  mdc_axi_txn   cur_w;
  mdc_axi_txn   cur_ar;
  int           w_beat;
  longint       cycle;
  bit           in_reset;
  logic         rst_q = 1'b1;

  // Previous cycle of the response channels, for the stability checks
  logic                    bvalid_q;
  logic                    bready_q;
  logic [             5:0] bid_q;
  logic [             1:0] bresp_q;
  logic                    rvalid_q;
  logic                    rready_q;
  logic [             5:0] rid_q;
  logic [8*DATA_BYTES-1:0] rdata_q;
  logic [             1:0] rresp_q;
  logic                    rlast_q;

  initial begin
    port_agent = get_agent(PORT);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    bready  = 1'b0;
    rready  = 1'b0;
    awlock  = 1'b0;
    awcache = '0;
    awprot  = '0;
    awqos   = '0;
    arlock  = 1'b0;
    arcache = '0;
    arprot  = '0;
    arqos   = '0;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // AxLOCK, AxCACHE, AxPROT and AxQOS of one transaction
  function automatic bit [11:0] draw_sideband();
    if (!pct_hit(port_agent.sideband_pct)) return 12'd0;
    port_agent.locked_sent++;
    return {1'b1, 11'($urandom)};
  endfunction

  function automatic bit [255:0] wide(logic [8*DATA_BYTES-1:0] value);
    bit [255:0] w = '0;
    w[8*DATA_BYTES-1:0] = value;
    return w;
  endfunction

  // ==========================================================================
  // Slave output checks
  // ==========================================================================
  always @(posedge clk) begin
    rst_q <= rst_n;
    if (!rst_n) begin
      if (!rst_q && (awready || wready || arready || bvalid || rvalid))
        port_agent.error("a ready or valid output is high during reset");
    end else begin
      if (bvalid_q && !bready_q && (!bvalid || bid != bid_q || bresp != bresp_q))
        port_agent.error("B changed or dropped before its handshake");
      if (rvalid_q && !rready_q && (!rvalid || rid != rid_q || rdata != rdata_q || rresp != rresp_q || rlast != rlast_q))
        port_agent.error("R changed or dropped before its handshake");
    end
    bvalid_q <= rst_n && bvalid;
    bready_q <= bready;
    bid_q    <= bid;
    bresp_q  <= bresp;
    rvalid_q <= rst_n && rvalid;
    rready_q <= rready;
    rid_q    <= rid;
    rdata_q  <= rdata;
    rresp_q  <= rresp;
    rlast_q  <= rlast;
  end

  // ==========================================================================
  // Channels
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      if (!in_reset) port_agent.reset(cycle);
      in_reset = 1'b1;
      cur_aw   = null;
      cur_w    = null;
      cur_ar   = null;
      w_beat   = 0;
      port_agent.aw_busy = 1'b0;
      port_agent.w_busy  = 1'b0;
      port_agent.ar_busy = 1'b0;
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
      arvalid <= 1'b0;
      bready  <= 1'b0;
      rready  <= 1'b0;
    end else begin
      in_reset = 1'b0;

      // Write address
      if (awvalid && awready) begin
        port_agent.aw_accept(cur_aw, cycle);
        cur_aw = null;
      end
      if (cur_aw == null && port_agent.aw_q.size() > 0 && !pct_hit(port_agent.aw_gap_pct)) begin
        cur_aw = port_agent.aw_q.pop_front();
        cur_aw.presented = 1'b1;
      end
      port_agent.aw_busy = (cur_aw != null);
      awvalid <= (cur_aw != null);
      if (cur_aw != null) begin
        awid    <= cur_aw.id;
        awaddr  <= cur_aw.addr;
        awlen   <= 8'(cur_aw.len);
        awsize  <= 3'(cur_aw.size);
        awburst <= 2'(cur_aw.burst);
      end
      if (cur_aw != null && !awvalid) {awlock, awcache, awprot, awqos} <= draw_sideband();

      // Write data, in AW order
      if (wvalid && wready) begin
        port_agent.w_bytes += longint'(cur_w.bytes_in_beat(w_beat));
        w_beat++;
        cur_w.w_beats = w_beat;
        if (w_beat > cur_w.len) begin
          port_agent.w_last(cur_w, cycle);
          cur_w  = null;
          w_beat = 0;
        end
      end
      if (wvalid && !wready) wvalid <= 1'b1;
      else begin
        if (cur_w == null && port_agent.w_q.size() > 0) cur_w = port_agent.w_q.pop_front();
        if (cur_w != null && !pct_hit(port_agent.w_gap_pct)) begin
          wvalid <= 1'b1;
          wdata  <= cur_w.data[w_beat][8*DATA_BYTES-1:0];
          wstrb  <= cur_w.strb[w_beat][DATA_BYTES-1:0];
          wlast  <= (w_beat == cur_w.len);
        end else wvalid <= 1'b0;
      end

      port_agent.w_busy = (cur_w != null);

      // Write response
      if (bvalid && bready) port_agent.b_resp(bid, bresp, cycle);
      bready <= pct_hit(port_agent.bready_pct);

      // Read address
      if (arvalid && arready) begin
        port_agent.ar_accept(cur_ar, cycle);
        cur_ar = null;
      end
      if (cur_ar == null && port_agent.ar_q.size() > 0 && !pct_hit(port_agent.ar_gap_pct)) begin
        cur_ar = port_agent.ar_q.pop_front();
        cur_ar.presented = 1'b1;
      end
      port_agent.ar_busy = (cur_ar != null);
      arvalid <= (cur_ar != null);
      if (cur_ar != null) begin
        arid    <= cur_ar.id;
        araddr  <= cur_ar.addr;
        arlen   <= 8'(cur_ar.len);
        arsize  <= 3'(cur_ar.size);
        arburst <= 2'(cur_ar.burst);
      end
      if (cur_ar != null && !arvalid) {arlock, arcache, arprot, arqos} <= draw_sideband();

      // Read data
      if (rvalid && rready) port_agent.r_beat(rid, wide(rdata), rresp, rlast, cycle);
      rready <= pct_hit(port_agent.rready_pct);
    end
  end

endmodule
