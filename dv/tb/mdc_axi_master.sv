// ============================================================================
// mdc_axi_master.sv : AXI4 manager tasks for single INCR bursts
// ============================================================================

module mdc_axi_master #(
    parameter int DATA_W = 128,
    parameter int PORT   = 0
) (
    input  logic                clk,
    input  logic                rst_n,
    output logic [         5:0] awid,
    output logic [        31:0] awaddr,
    output logic [         7:0] awlen,
    output logic [         2:0] awsize,
    output logic [         1:0] awburst,
    output logic                awlock,
    output logic [         3:0] awcache,
    output logic [         2:0] awprot,
    output logic [         3:0] awqos,
    output logic                awvalid,
    input  logic                awready,
    output logic [  DATA_W-1:0] wdata,
    output logic [DATA_W/8-1:0] wstrb,
    output logic                wlast,
    output logic                wvalid,
    input  logic                wready,
    input  logic [         5:0] bid,
    input  logic [         1:0] bresp,
    input  logic                bvalid,
    output logic                bready,
    output logic [         5:0] arid,
    output logic [        31:0] araddr,
    output logic [         7:0] arlen,
    output logic [         2:0] arsize,
    output logic [         1:0] arburst,
    output logic                arlock,
    output logic [         3:0] arcache,
    output logic [         2:0] arprot,
    output logic [         3:0] arqos,
    output logic                arvalid,
    input  logic                arready,
    input  logic [         5:0] rid,
    input  logic [  DATA_W-1:0] rdata,
    input  logic [         1:0] rresp,
    input  logic                rlast,
    input  logic                rvalid,
    output logic                rready
);

  localparam int STRB_W = DATA_W / 8;
  localparam logic [1:0] BURST_INCR = 2'd1;

  typedef bit [DATA_W-1:0] beat_t;
  typedef bit [STRB_W-1:0] strb_t;

  int unsigned timeout_cycles = 20000;
  int          writes_done;
  int          reads_done;

  initial begin
    awid    = '0;
    awaddr  = '0;
    awlen   = '0;
    awsize  = '0;
    awburst = BURST_INCR;
    awlock  = 1'b0;
    awcache = '0;
    awprot  = '0;
    awqos   = '0;
    awvalid = 1'b0;
    wdata   = '0;
    wstrb   = '0;
    wlast   = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b0;
    arid    = '0;
    araddr  = '0;
    arlen   = '0;
    arsize  = '0;
    arburst = BURST_INCR;
    arlock  = 1'b0;
    arcache = '0;
    arprot  = '0;
    arqos   = '0;
    arvalid = 1'b0;
    rready  = 1'b0;
  end

  function automatic int unsigned full_size();
    return $clog2(STRB_W);
  endfunction

  task automatic wait_cycle(ref int unsigned waited, input string what);
    @(posedge clk);
    if (++waited > timeout_cycles) $fatal(1, "AXI port %0d: timeout waiting for %s", PORT, what);
  endtask

  // --------------------------------------------------------------------------
  // Write: AW and W in parallel, then B
  // --------------------------------------------------------------------------
  task automatic write(input bit [5:0] id, input bit [31:0] addr, input beat_t data[$], input strb_t strb[$],
                       output bit [1:0] resp, input int unsigned size = full_size());
    int unsigned waited = 0;
    if (data.size() == 0 || data.size() > 256 || strb.size() != data.size())
      $fatal(1, "AXI port %0d: bad write burst of %0d beats", PORT, data.size());
    @(posedge clk);
    fork
      begin
        int unsigned aw_wait = 0;
        awid    <= id;
        awaddr  <= addr;
        awlen   <= 8'(data.size() - 1);
        awsize  <= 3'(size);
        awburst <= BURST_INCR;
        awvalid <= 1'b1;
        do wait_cycle(aw_wait, "AWREADY"); while (!awready);
        awvalid <= 1'b0;
      end
      begin
        foreach (data[i]) begin
          int unsigned w_wait = 0;
          wdata  <= data[i];
          wstrb  <= strb[i];
          wlast  <= (i == data.size() - 1);
          wvalid <= 1'b1;
          do wait_cycle(w_wait, "WREADY"); while (!wready);
        end
        wvalid <= 1'b0;
        wlast  <= 1'b0;
      end
    join
    bready <= 1'b1;
    do wait_cycle(waited, "BVALID"); while (!bvalid);
    if (bid != id) $fatal(1, "AXI port %0d: BID %0d, expected %0d", PORT, bid, id);
    resp = bresp;
    bready <= 1'b0;
    writes_done++;
  endtask

  // --------------------------------------------------------------------------
  // Read: AR, then every R beat of the burst
  // --------------------------------------------------------------------------
  task automatic read(input bit [5:0] id, input bit [31:0] addr, input int unsigned beats, output beat_t data[$],
                      output bit [1:0] resp[$], input int unsigned size = full_size());
    int unsigned waited = 0;
    if (beats == 0 || beats > 256) $fatal(1, "AXI port %0d: bad read burst of %0d beats", PORT, beats);
    data.delete();
    resp.delete();
    @(posedge clk);
    arid    <= id;
    araddr  <= addr;
    arlen   <= 8'(beats - 1);
    arsize  <= 3'(size);
    arburst <= BURST_INCR;
    arvalid <= 1'b1;
    do wait_cycle(waited, "ARREADY"); while (!arready);
    arvalid <= 1'b0;
    rready  <= 1'b1;
    waited = 0;
    while (data.size() < beats) begin
      wait_cycle(waited, "RVALID");
      if (rvalid) begin
        if (rid != id) $fatal(1, "AXI port %0d: RID %0d, expected %0d", PORT, rid, id);
        if (rlast != (data.size() == beats - 1)) $fatal(1, "AXI port %0d: RLAST wrong on beat %0d", PORT, data.size());
        data.push_back(rdata);
        resp.push_back(rresp);
      end
    end
    rready <= 1'b0;
    reads_done++;
  endtask

endmodule
