// ============================================================================
// mdc_hazard_chk.sv : hazard tracker handshake and pool checker
// ============================================================================

module mdc_hazard_chk #(
    parameter POOL     = 68,
    parameter IDX_W    = 7,
    parameter RD_DEPTH = 16,
    parameter RD_CNT_W = 5
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire [           3:0] fe_rd_valid,
    input wire [           3:0] fe_rd_ready,
    input wire [          27:0] fe_rd_bslot,
    input wire [           3:0] fe_wr_valid,
    input wire [           3:0] fe_wr_ready,
    input wire [          27:0] fe_wr_bslot,
    input wire [           3:0] hz_rd_valid,
    input wire [           3:0] hz_wr_valid,
    input wire [           3:0] arb_rd_take,
    input wire [           3:0] arb_wr_take,
    input wire                  accept_en_q,
    input wire                  rd_s_valid,
    input wire                  wr_s_valid,
    input wire [     IDX_W-1:0] wr_s_index,
    input wire [      POOL-1:0] rd_match,
    input wire [      POOL-1:0] wr_match,
    input wire [      POOL-1:0] pool_pending_q,
    input wire [      POOL-1:0] clr_hot,
    input wire                  clr_valid_q,
    input wire [     IDX_W-1:0] clr_idx_q,
    input wire [4*RD_CNT_W-1:0] rd_count,
    input wire                  hz_chunk_pend
);

  // --------------------------------------------------------------------------
  // Front-end handshakes
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n)
      (fe_rd_ready & ~fe_rd_valid) == 4'd0 && (fe_wr_ready & ~fe_wr_valid) == 4'd0);

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      fe_rd_ready
  ) && $onehot0(
      fe_wr_ready
  ));

  assert property (@(posedge clk) disable iff (!rst_n)
      !accept_en_q |-> (fe_rd_ready == 4'd0 && fe_wr_ready == 4'd0));

  genvar gp;
  generate
    for (gp = 0; gp < 4; gp = gp + 1) begin : g_port
      assert property (@(posedge clk) disable iff (!rst_n)
          fe_rd_valid[gp] && !fe_rd_ready[gp] |=>
          fe_rd_valid[gp] && $stable(
          fe_rd_bslot[7*gp+:7]
      ));

      assert property (@(posedge clk) disable iff (!rst_n)
          fe_wr_valid[gp] && !fe_wr_ready[gp] |=>
          fe_wr_valid[gp] && $stable(
          fe_wr_bslot[7*gp+:7]
      ));

      assert property (@(posedge clk) disable iff (!rst_n)
          rd_count[gp*RD_CNT_W+:RD_CNT_W] <= RD_DEPTH);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Pool invariants
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n) wr_s_valid |-> !pool_pending_q[wr_s_index]);

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rd_match) && $onehot0(wr_match));

  assert property (@(posedge clk) disable iff (!rst_n) clr_valid_q |-> pool_pending_q[clr_idx_q]);

  assert property (@(posedge clk) disable iff (!rst_n)
      ((rd_match | wr_match) & clr_hot) == {POOL{1'b0}});

  // --------------------------------------------------------------------------
  // Arbiter takes
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n)
      (arb_rd_take & ~hz_rd_valid) == 4'd0 && (arb_wr_take & ~hz_wr_valid) == 4'd0);

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({arb_rd_take, arb_wr_take}));

  // A chunk is held for a cycle at least before the arbiter takes it
  assert property (@(posedge clk) disable iff (!rst_n)
      (|{arb_rd_take, arb_wr_take}) |-> hz_chunk_pend);

  cover property (@(posedge clk) disable iff (!rst_n) rd_s_valid && (|rd_match));
  cover property (@(posedge clk) disable iff (!rst_n) wr_s_valid && (|wr_match));

endmodule

bind mdc_hazard mdc_hazard_chk #(
    .POOL    (MDC_WPOOL_SIZE),
    .IDX_W   (MDC_WPOOL_IDX_W),
    .RD_DEPTH(RD_DEPTH),
    .RD_CNT_W(RD_CNT_W)
) u_hazard_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .fe_rd_valid   (fe_rd_valid),
    .fe_rd_ready   (fe_rd_ready),
    .fe_rd_bslot   (fe_rd_bslot),
    .fe_wr_valid   (fe_wr_valid),
    .fe_wr_ready   (fe_wr_ready),
    .fe_wr_bslot   (fe_wr_bslot),
    .hz_rd_valid   (hz_rd_valid),
    .hz_wr_valid   (hz_wr_valid),
    .arb_rd_take   (arb_rd_take),
    .arb_wr_take   (arb_wr_take),
    .accept_en_q   (hz_accept_en_q),
    .rd_s_valid    (hz_rd_s_valid),
    .wr_s_valid    (hz_wr_s_valid),
    .wr_s_index    (hz_wr_s_index),
    .rd_match      (hz_rd_match),
    .wr_match      (hz_wr_match),
    .pool_pending_q(hz_pool_pending_q),
    .clr_hot       (hz_clr_hot),
    .clr_valid_q   (hz_clr_valid_q),
    .clr_idx_q     (hz_clr_idx_q),
    .rd_count      (hz_rd_count),
    .hz_chunk_pend (hz_chunk_pend)
);
