// ============================================================================
// mdc_calib_chk.sv : calibration and handshake assertions
// ============================================================================

module mdc_calib_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] cfg_cal0,
    input logic [31:0] cfg_cal1,
    input logic        ref_tick,
    input logic        train_rise,
    input logic        cal_zq_due_q,
    input logic        cal_zq_force_q,
    input logic        cal_tr_due_q,
    input logic        cal_tr_force_q,
    input logic [ 1:0] cal_zq_state_q,
    input logic [ 1:0] cal_hs_state_q,
    input logic        mreq_valid,
    input logic [ 4:0] mreq_op,
    input logic        slot_valid,
    input logic [ 4:0] slot_op,
    input logic        slot_maint,
    input logic [ 1:0] slot_mreq,
    input logic        mreq_force,
    input logic        other_mreq_valid,
    input logic        cal_hold,
    input logic        ref_prep_req,
    input logic        ref_prep_done,
    input logic        pif_idle,
    input logic        tm_idle,
    input logic [15:0] sched_bank_open,
    input logic        phy_upd_req,
    input logic        phy_upd_ack,
    input logic        phy_train_start,
    input logic        phy_train_done,
    input logic        oos_train_req,
    input logic        oos_train_done,
    input logic        seq_train_req,
    input logic        seq_train_done
);

  `include "mdc_defs.vh"
  `include "mdc_regmap.vh"

  localparam int COUNT_W = 17;

  // --------------------------------------------------------------------------
  // Request handshake
  // --------------------------------------------------------------------------
  // The manager's command in the slot register stands for its grant
  wire own_slot = slot_valid && slot_maint && (slot_mreq == 2'(MDC_MREQ_CALIB));

  assert property (@(posedge clk) disable iff (!rst_n)
      own_slot |-> $past(mreq_valid) && (slot_op == $past(mreq_op)))
  else $error("calibration command %0d in the slot without a request", slot_op);

  assert property (@(posedge clk) disable iff (!rst_n)
      mreq_valid |-> (mreq_op inside {MDC_OP_ZQS, MDC_OP_ZQL, MDC_OP_PREA}))
  else $error("calibration manager requested opcode %0d", mreq_op);

  assert property (@(posedge clk) disable iff (!rst_n) own_slot |-> !mreq_valid)
  else $error("calibration request held while its command was in the slot");

  assert property (@(posedge clk) disable iff (!rst_n)
      own_slot |=> !mreq_valid || (mreq_op != $past(
      slot_op
  )))
  else $error("calibration request repeated after its command");

  // A ZQS is always followed by its ZQL
  assert property (@(posedge clk) disable iff (!rst_n)
      own_slot && (slot_op == MDC_OP_ZQS) |=> mreq_valid && (mreq_op == MDC_OP_ZQL))
  else $error("ZQS not followed by a ZQL request");

  assert property (@(posedge clk) disable iff (!rst_n)
      mreq_valid && (mreq_op == MDC_OP_ZQL) |=> own_slot ||
      (mreq_valid && (mreq_op == MDC_OP_ZQL)))
  else $error("ZQL request dropped before it was issued");

  // Before its deadline a ZQS never follows a cycle with a refresh or
  // sequencer request
  a_zq_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      mreq_valid && (mreq_op == MDC_OP_ZQS) && !mreq_force |-> !$past(
      other_mreq_valid
  ))
  else $error("ZQS requested after another maintenance request was pending");

  c_zq_clear :
  cover property (@(posedge clk) disable iff (!rst_n)
      (cal_zq_state_q == 2'd1) && !mreq_valid && $past(other_mreq_valid));

  // --------------------------------------------------------------------------
  // Intervals in refresh ticks
  // --------------------------------------------------------------------------
  // Ticks since the last ZQS in the slot and since the last retraining
  // window, counted here from the shared refresh tick. A tick in the cycle
  // of the ZQS or of the window opening belongs to the old interval.
  logic [COUNT_W-1:0] zq_ticks;
  logic [COUNT_W-1:0] tr_ticks;
  logic               zq_due_exp;
  logic               zq_force_exp;
  logic               tr_due_exp;
  logic               tr_force_exp;

  wire                slot_zqs = slot_valid && (slot_op == MDC_OP_ZQS);
  wire  [COUNT_W-1:0] zq_period = COUNT_W'(cfg_cal0[CAL_PERIOD_LSB+:16]);
  wire  [COUNT_W-1:0] zq_limit = COUNT_W'(cfg_cal0[CAL_LIMIT_LSB+:16]);
  wire  [COUNT_W-1:0] tr_period = COUNT_W'(cfg_cal1[CAL_PERIOD_LSB+:16]);
  wire  [COUNT_W-1:0] tr_limit = COUNT_W'(cfg_cal1[CAL_LIMIT_LSB+:16]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zq_ticks     <= '0;
      tr_ticks     <= '0;
      zq_due_exp   <= 1'b0;
      zq_force_exp <= 1'b0;
      tr_due_exp   <= 1'b0;
      tr_force_exp <= 1'b0;
    end else begin
      if (slot_zqs) zq_ticks <= '0;
      else if (ref_tick && !(&zq_ticks)) zq_ticks <= zq_ticks + 1'b1;
      if (train_rise) tr_ticks <= '0;
      else if (ref_tick && !(&tr_ticks)) tr_ticks <= tr_ticks + 1'b1;

      zq_due_exp   <= !slot_zqs && (zq_ticks >= zq_period);
      zq_force_exp <= !slot_zqs && (zq_ticks >= zq_period + zq_limit);
      tr_due_exp   <= !train_rise && (tr_ticks >= tr_period);
      tr_force_exp <= !train_rise && (tr_ticks >= tr_period + tr_limit);
    end
  end

  a_zq_interval :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cal_zq_due_q == zq_due_exp) && (cal_zq_force_q == zq_force_exp))
  else $error("ZQ due %0d force %0d after %0d ticks, PERIOD %0d LIMIT %0d", cal_zq_due_q,
              cal_zq_force_q, zq_ticks, zq_period, zq_limit);

  a_train_interval :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cal_tr_due_q == tr_due_exp) && (cal_tr_force_q == tr_force_exp))
  else $error("retraining due %0d force %0d after %0d ticks, PERIOD %0d LIMIT %0d",
              cal_tr_due_q, cal_tr_force_q, tr_ticks, tr_period, tr_limit);

  // --------------------------------------------------------------------------
  // Windows
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n) !(phy_train_start && phy_upd_ack))
  else $error("retraining and update windows open together");

  assert property (@(posedge clk) disable iff (!rst_n)
      (phy_train_start || phy_upd_ack) |-> cal_hold && !mreq_valid && ref_prep_req)
  else $error("window open without hold and headroom, or with a request");

  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      phy_train_start
  ) |-> $past(
      ref_prep_done && pif_idle && tm_idle && (sched_bank_open == 16'd0)
  ))
  else $error("retraining window opened before the channel was prepared");

  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      phy_upd_ack
  ) |-> $past(
      ref_prep_done && pif_idle && phy_upd_req
  ))
  else $error("update window opened before the channel was prepared");

  assert property (@(posedge clk) disable iff (!rst_n) $fell(phy_upd_ack) |-> !$past(phy_upd_req))
  else $error("update acknowledge dropped while the request was high");

  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      phy_train_start
  ) |-> $past(
      phy_train_done
  ))
  else $error("retraining window closed before phy_train_done");

  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      phy_train_start
  ) |-> !$past(
      phy_train_done
  ))
  else $error("retraining started while the previous done was high");

  // --------------------------------------------------------------------------
  // Answers to other units
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n) oos_train_done |-> oos_train_req)
  else $error("out-of-step retraining answered without a request");

  assert property (@(posedge clk) disable iff (!rst_n) seq_train_done |-> seq_train_req)
  else $error("switch retraining answered without a request");

  assert property (@(posedge clk) disable iff (!rst_n) oos_train_done |=> !oos_train_done)
  else $error("out-of-step answer longer than one cycle");

  // --------------------------------------------------------------------------
  // State invariants
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n) cal_zq_state_q != 2'd3)
  else $error("ZQ state out of range");

  assert property (@(posedge clk) disable iff (!rst_n)
      (cal_hs_state_q == 2'd2) |-> (cal_zq_state_q == 2'd0))
  else $error("PREA of a retraining requested during a ZQ calibration");

endmodule

bind mdc_calib mdc_calib_chk u_calib_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg_cal0        (cfg_cal0),
    .cfg_cal1        (cfg_cal1),
    .ref_tick        (ref_tick),
    .train_rise      (train_rise),
    .cal_zq_due_q    (cal_zq_due_q),
    .cal_zq_force_q  (cal_zq_force_q),
    .cal_tr_due_q    (cal_tr_due_q),
    .cal_tr_force_q  (cal_tr_force_q),
    .cal_zq_state_q  (cal_zq_state_q),
    .cal_hs_state_q  (cal_hs_state_q),
    .mreq_valid      (mreq_valid),
    .mreq_op         (mreq_op),
    .slot_valid      (slot_valid),
    .slot_op         (slot_op),
    .slot_maint      (slot_maint),
    .slot_mreq       (slot_mreq),
    .mreq_force      (mreq_force),
    .other_mreq_valid(other_mreq_valid),
    .cal_hold        (cal_hold),
    .ref_prep_req    (ref_prep_req),
    .ref_prep_done   (ref_prep_done),
    .pif_idle        (pif_idle),
    .tm_idle         (tm_idle),
    .sched_bank_open (sched_bank_open),
    .phy_upd_req     (phy_upd_req),
    .phy_upd_ack     (phy_upd_ack),
    .phy_train_start (phy_train_start),
    .phy_train_done  (phy_train_done),
    .oos_train_req   (oos_train_req),
    .oos_train_done  (oos_train_done),
    .seq_train_req   (seq_train_req),
    .seq_train_done  (seq_train_done)
);
