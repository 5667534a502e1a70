// ============================================================================
// mdc_phy_if_chk.sv : PHY interface unit assertions
// ============================================================================

module mdc_phy_if_chk #(
    parameter int LAUNCH_DEPTH  = 32,
    parameter int CAPTURE_DEPTH = 24
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               init_done,
    input logic [                      511:0] tset_active,
    input logic                               slot_valid,
    input logic                               slot_maint,
    input logic                               phy_cmd_valid,
    input logic                               slot_write,
    input logic                               slot_read,
    input logic                               launch_fire,
    input logic                               launch_full,
    input logic                               launch_empty,
    input logic                               launch_req_d2,
    input logic                               launch_beat1_pend_q,
    input logic                               capture_full,
    input logic                               capture_empty,
    input logic                               capture_pop,
    input logic [ $clog2(LAUNCH_DEPTH+1)-1:0] launch_count,
    input logic [$clog2(CAPTURE_DEPTH+1)-1:0] capture_count,
    input logic                               phy_wr_valid,
    input logic                               rb_wr_valid,
    input logic                               rb_wr_err,
    input logic [                      255:0] rb_wr_data,
    input logic                               mrr_valid,
    input logic                               mrr_err,
    input logic [                        7:0] mrr_data,
    input logic                               pif_rd_block,
    input logic                               ev_oos,
    input logic                               st_oos,
    input logic                               oos_train_req,
    input logic                               pif_idle
);

  `include "mdc_tset.vh"

  wire  [TS_WDLY_W-1:0] wdly = tset_active[TS_WDLY_LSB+:TS_WDLY_W];
  wire  [TS_RWIN_W-1:0] rwin = tset_active[TS_RWIN_LSB+:TS_RWIN_W];

  // --------------------------------------------------------------------------
  // Read spacing tracker
  // --------------------------------------------------------------------------
  // Bursts are two beats long, so reads stay two cycles apart at RWIN 0
  logic [  TS_RWIN_W:0] chk_read_gap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_read_gap <= '0;
    end else if (slot_read) begin
      chk_read_gap <= (rwin == '0) ? {{TS_RWIN_W{1'b0}}, 1'b1} : {1'b0, rwin};
    end else if (chk_read_gap != '0) begin
      chk_read_gap <= chk_read_gap - 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Command slot
  // --------------------------------------------------------------------------
  a_cmd_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) phy_cmd_valid |-> (init_done || slot_maint))
  else $error("traffic command on the PHY before initialization");

  a_wdly_min :
  assert property (@(posedge clk) disable iff (!rst_n) slot_write |-> (wdly >= TS_WDLY_MIN))
  else $error("write issued with a write-data delay below the minimum");

  a_write_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) slot_write |=> !slot_write)
  else $error("writes in consecutive slots overlap their data beats");

  a_read_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) slot_read |-> (chk_read_gap == '0))
  else $error("read windows overlap");

  // --------------------------------------------------------------------------
  // Launch and capture queues
  // --------------------------------------------------------------------------
  a_launch_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) slot_write |-> !launch_full)
  else $error("write launch queue overflow");

  a_launch_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) launch_fire |-> !launch_empty)
  else $error("write launch from an empty queue");

  a_beat_collision :
  assert property (@(posedge clk) disable iff (!rst_n) !(launch_req_d2 && launch_beat1_pend_q))
  else $error("write beats of two launches collide");

  a_capture_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) slot_read |-> !capture_full)
  else $error("read capture queue overflow");

  a_capture_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) capture_pop |-> !capture_empty)
  else $error("read capture pop from an empty queue");

  // The registered flags follow the count
  a_launch_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      (launch_empty == (launch_count == '0)) && (launch_full == (launch_count == LAUNCH_DEPTH)))
  else $error("launch queue flags disagree with its count %0d", launch_count);

  a_capture_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      (capture_empty == (capture_count == '0)) && (capture_full == (capture_count == CAPTURE_DEPTH)))
  else $error("capture queue flags disagree with its count %0d", capture_count);

  a_full_blocks :
  assert property (@(posedge clk) disable iff (!rst_n) capture_full |-> pif_rd_block)
  else $error("capture queue full without read block");

  // --------------------------------------------------------------------------
  // Results and recovery
  // --------------------------------------------------------------------------
  a_one_result :
  assert property (@(posedge clk) disable iff (!rst_n) !(rb_wr_valid && mrr_valid))
  else $error("two read results in one cycle");

  a_err_no_data :
  assert property (@(posedge clk) disable iff (!rst_n) (rb_wr_valid && rb_wr_err) |-> (rb_wr_data == '0))
  else $error("error answer carries data");

  a_mrr_err_no_data :
  assert property (@(posedge clk) disable iff (!rst_n) (mrr_valid && mrr_err) |-> (mrr_data == '0))
  else $error("invalid MRR result carries data");

  a_oos_blocks :
  assert property (@(posedge clk) disable iff (!rst_n) st_oos |-> pif_rd_block)
  else $error("reads not blocked during recovery");

  a_train_blocks :
  assert property (@(posedge clk) disable iff (!rst_n) oos_train_req |-> pif_rd_block)
  else $error("reads not blocked before retraining");

  a_oos_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ev_oos |=> !ev_oos)
  else $error("out-of-step event longer than one cycle");

  a_oos_entry :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(st_oos) |-> ev_oos)
  else $error("recovery entered without an event");

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) pif_idle |-> (!phy_wr_valid && !st_oos && capture_empty && launch_empty && !slot_valid))
  else $error("idle with work in flight");

  c_recovery :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(st_oos));

  c_block_full :
  cover property (@(posedge clk) disable iff (!rst_n) pif_rd_block && !st_oos && slot_read);

endmodule

bind mdc_phy_if mdc_phy_if_chk #(
    .LAUNCH_DEPTH (LAUNCH_DEPTH),
    .CAPTURE_DEPTH(CAPTURE_DEPTH)
) u_phy_if_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .init_done          (init_done),
    .tset_active        (tset_active),
    .slot_valid         (slot_valid),
    .slot_maint         (slot_maint),
    .phy_cmd_valid      (phy_cmd_valid),
    .slot_write         (slot_write),
    .slot_read          (slot_read),
    .launch_fire        (launch_fire),
    .launch_full        (launch_full),
    .launch_empty       (launch_empty),
    .launch_req_d2      (launch_req_d2),
    .launch_beat1_pend_q(launch_beat1_pend_q),
    .capture_full       (capture_full),
    .capture_empty      (capture_empty),
    .capture_pop        (capture_pop),
    .launch_count       (launch_count),
    .capture_count      (capture_count),
    .phy_wr_valid       (phy_wr_valid),
    .rb_wr_valid        (rb_wr_valid),
    .rb_wr_err          (rb_wr_err),
    .rb_wr_data         (rb_wr_data),
    .mrr_valid          (mrr_valid),
    .mrr_err            (mrr_err),
    .mrr_data           (mrr_data),
    .pif_rd_block       (pif_rd_block),
    .ev_oos             (ev_oos),
    .st_oos             (st_oos),
    .oos_train_req      (oos_train_req),
    .pif_idle           (pif_idle)
);
