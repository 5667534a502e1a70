// ============================================================================
// mdc_port_fe_chk.sv : AXI and chunk handshake checks of a port
// ============================================================================

module mdc_port_fe_chk #(
    parameter int NUM_CH       = 2,
    parameter int DATA_W       = 128,
    parameter int RD_TXNS      = 32,
    parameter int WR_TXNS      = 16,
    parameter int RD_CMD_CNT_W = 6,
    parameter int WR_CMD_CNT_W = 5
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    ar_take,
    input logic [RD_CMD_CNT_W-1:0] ar_cmd_count,
    input logic                    aw_take,
    input logic [WR_CMD_CNT_W-1:0] aw_cmd_count,
    input logic [             5:0] s_awid,
    input logic                    s_awvalid,
    input logic                    s_awready,
    input logic                    s_wvalid,
    input logic                    s_wready,
    input logic [             5:0] s_bid,
    input logic [             1:0] s_bresp,
    input logic                    s_bvalid,
    input logic                    s_bready,
    input logic                    s_arvalid,
    input logic                    s_arready,
    input logic [             5:0] s_rid,
    input logic [      DATA_W-1:0] s_rdata,
    input logic [             1:0] s_rresp,
    input logic                    s_rlast,
    input logic                    s_rvalid,
    input logic                    s_rready,
    input logic [      NUM_CH-1:0] fe_rd_valid,
    input logic [      NUM_CH-1:0] fe_rd_ready,
    input logic [    NUM_CH*7-1:0] fe_rd_bslot,
    input logic [    NUM_CH*4-1:0] fe_rd_bank,
    input logic [   NUM_CH*16-1:0] fe_rd_row,
    input logic [    NUM_CH*6-1:0] fe_rd_col,
    input logic [      NUM_CH-1:0] fe_wr_valid,
    input logic [      NUM_CH-1:0] fe_wr_ready,
    input logic [    NUM_CH*7-1:0] fe_wr_bslot,
    input logic [    NUM_CH*4-1:0] fe_wr_bank,
    input logic [   NUM_CH*16-1:0] fe_wr_row,
    input logic [    NUM_CH*6-1:0] fe_wr_col,
    input logic [      NUM_CH-1:0] fe_wr_masked
);

  // --------------------------------------------------------------------------
  // Nothing is accepted in reset
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) !rst_n |-> !s_awready && !s_wready && !s_arready)
  else $fatal(1, "port ready while in reset");

  // --------------------------------------------------------------------------
  // Command queues never full at a handshake
  // --------------------------------------------------------------------------
  // arready and awready follow the free transaction slots alone, which is
  // safe only while each queue has room for every slot
  assert property (@(posedge clk) disable iff (!rst_n) ar_take |-> ar_cmd_count < RD_CMD_CNT_W'(RD_TXNS))
  else $fatal(1, "AR accepted into a full command queue");

  assert property (@(posedge clk) disable iff (!rst_n) aw_take |-> aw_cmd_count < WR_CMD_CNT_W'(WR_TXNS))
  else $fatal(1, "AW accepted into a full command queue");

  cover property (@(posedge clk) disable iff (!rst_n) ar_take && ar_cmd_count > RD_CMD_CNT_W'(2));
  cover property (@(posedge clk) disable iff (!rst_n) aw_take && aw_cmd_count > WR_CMD_CNT_W'(2));

  // --------------------------------------------------------------------------
  // Response channel stability
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n)
      s_bvalid && !s_bready |=> s_bvalid && $stable(
      s_bid
  ) && $stable(
      s_bresp
  ))
  else $fatal(1, "B changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_rvalid && !s_rready |=> s_rvalid && $stable(
      s_rid
  ) && $stable(
      s_rdata
  ) && $stable(
      s_rresp
  ) && $stable(
      s_rlast
  ))
  else $fatal(1, "R changed before its handshake");

  // --------------------------------------------------------------------------
  // Chunk offers hold until taken
  // --------------------------------------------------------------------------
  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    assert property (@(posedge clk) disable iff (!rst_n)
        fe_rd_valid[c] && !fe_rd_ready[c] |=> fe_rd_valid[c]
            && $stable(
        fe_rd_bslot[c*7+:7]
    ) && $stable(
        fe_rd_bank[c*4+:4]
    ) && $stable(
        fe_rd_row[c*16+:16]
    ) && $stable(
        fe_rd_col[c*6+:6]
    ))
    else $fatal(1, "read chunk offer changed on channel %0d", c);

    assert property (@(posedge clk) disable iff (!rst_n)
        fe_wr_valid[c] && !fe_wr_ready[c] |=> fe_wr_valid[c]
            && $stable(
        fe_wr_bslot[c*7+:7]
    ) && $stable(
        fe_wr_bank[c*4+:4]
    ) && $stable(
        fe_wr_row[c*16+:16]
    ) && $stable(
        fe_wr_col[c*6+:6]
    ) && $stable(
        fe_wr_masked[c]
    ))
    else $fatal(1, "write chunk offer changed on channel %0d", c);
  end

  // --------------------------------------------------------------------------
  // Whole read bursts, one at a time
  // --------------------------------------------------------------------------
  logic       r_open;
  logic [5:0] r_open_id;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_open    <= 1'b0;
      r_open_id <= '0;
    end else if (s_rvalid && s_rready) begin
      r_open    <= !s_rlast;
      r_open_id <= s_rid;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) s_rvalid && r_open |-> s_rid == r_open_id)
  else $fatal(1, "R burst of id %0d interleaved with id %0d", r_open_id, s_rid);

  // --------------------------------------------------------------------------
  // Write responses in acceptance order
  // --------------------------------------------------------------------------
  logic [5:0] aw_order   [$];
  logic       b_order_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_order.delete();
      b_order_ok <= 1'b1;
    end else begin
      if (s_bvalid && s_bready) begin
        b_order_ok <= (aw_order.size() != 0) && (aw_order[0] == s_bid);
        if (aw_order.size() != 0) void'(aw_order.pop_front());
      end else begin
        b_order_ok <= 1'b1;
      end
      if (s_awvalid && s_awready) aw_order.push_back(s_awid);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) b_order_ok)
  else $fatal(1, "write response out of acceptance order");

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------
  cover property (@(posedge clk) disable iff (!rst_n) s_bvalid && s_bready && s_bresp == 2'b11);
  cover property (@(posedge clk) disable iff (!rst_n) s_rvalid && s_rready && s_rresp == 2'b10);
  cover property (@(posedge clk) disable iff (!rst_n) s_arvalid && !s_arready);
  cover property (@(posedge clk) disable iff (!rst_n) s_wvalid && !s_wready);

endmodule

bind mdc_port_fe mdc_port_fe_chk #(
    .NUM_CH      (NUM_CH),
    .DATA_W      (DATA_W),
    .RD_TXNS     (RD_TXNS),
    .WR_TXNS     (WR_TXNS),
    .RD_CMD_CNT_W(RD_CMD_CNT_W),
    .WR_CMD_CNT_W(WR_CMD_CNT_W)
) u_port_fe_chk (.*);
