// ============================================================================
// mdc_chan_chk.sv : channel assertions across units
// ============================================================================

module mdc_chan_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        init_done,
    input logic        sched_hold,
    input logic        pif_rd_block,
    input logic        pick_valid,
    input logic [ 4:0] pick_op,
    input logic        pick_maint,
    input logic        slot_valid,
    input logic [ 4:0] slot_op,
    input logic [ 3:0] slot_bank,
    input logic        slot_maint,
    input logic [15:0] tm_act_ok,
    input logic [15:0] tm_rd_ok,
    input logic [15:0] tm_wr_ok,
    input logic [15:0] tm_mwr_ok,
    input logic [15:0] tm_pre_ok,
    input logic [15:0] tm_refpb_ok,
    input logic        tm_prea_ok,
    input logic        tm_refab_ok,
    input logic        tm_mrw_ok,
    input logic        tm_mrr_ok,
    input logic        tm_pde_ok,
    input logic        tm_pdx_ok,
    input logic        tm_sre_ok,
    input logic        tm_srx_ok,
    input logic        tm_zqs_ok,
    input logic        tm_zql_ok,
    input logic        chan_idle,
    input logic        phy_wr_valid,
    input logic        rb_wr_valid,
    input logic        seq_mreq_valid,
    input logic        seq_mreq_grant,
    input logic [ 3:0] mreq_grant,
    input logic        ref_mreq_want,
    input logic [ 4:0] cal_mreq_op,
    input logic        cal_mreq_force,
    input logic        phy_upd_ack,
    input logic        phy_train_start,
    input logic        ref_paired,
    input logic        ref_run,
    input logic [15:0] sched_bank_open,
    input logic        cal_mreq_valid,
    input logic        pwr_mreq_valid,
    input logic        pwr_active,
    input logic        pwr_sr_prep,
    input logic        ref_ab_ready,
    input logic        cfg_ref_pb,
    input logic        ref_mreq_force,
    input logic        ref_ab_force,
    input logic        ref_pair_force,
    input logic        ref_ab_join_ok
);

  `include "mdc_defs.vh"

  // --------------------------------------------------------------------------
  // Legality seen by the timing engine in the cycle before the slot
  // --------------------------------------------------------------------------
  logic [15:0] act_ok_q;
  logic [15:0] rd_ok_q;
  logic [15:0] wr_ok_q;
  logic [15:0] mwr_ok_q;
  logic [15:0] pre_ok_q;
  logic [15:0] refpb_ok_q;
  logic [ 9:0] chan_ok_q;
  logic        hold_q;
  logic        rd_block_q;
  logic        legal_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_ok_q   <= '0;
      rd_ok_q    <= '0;
      wr_ok_q    <= '0;
      mwr_ok_q   <= '0;
      pre_ok_q   <= '0;
      refpb_ok_q <= '0;
      chan_ok_q  <= '0;
      hold_q     <= 1'b0;
      rd_block_q <= 1'b0;
    end else begin
      act_ok_q <= tm_act_ok;
      rd_ok_q <= tm_rd_ok;
      wr_ok_q <= tm_wr_ok;
      mwr_ok_q <= tm_mwr_ok;
      pre_ok_q <= tm_pre_ok;
      refpb_ok_q <= tm_refpb_ok;
      chan_ok_q <= {
        tm_prea_ok,
        tm_refab_ok,
        tm_mrw_ok,
        tm_mrr_ok,
        tm_pde_ok,
        tm_pdx_ok,
        tm_sre_ok,
        tm_srx_ok,
        tm_zqs_ok,
        tm_zql_ok
      };
      hold_q <= sched_hold;
      rd_block_q <= pif_rd_block;
    end
  end

  always_comb begin
    case (slot_op)
      MDC_OP_ACT:   legal_prev = act_ok_q[slot_bank];
      MDC_OP_RD:    legal_prev = rd_ok_q[slot_bank];
      MDC_OP_WR:    legal_prev = wr_ok_q[slot_bank];
      MDC_OP_MWR:   legal_prev = mwr_ok_q[slot_bank];
      MDC_OP_PRE:   legal_prev = pre_ok_q[slot_bank];
      MDC_OP_REFPB: legal_prev = refpb_ok_q[slot_bank];
      MDC_OP_PREA:  legal_prev = chan_ok_q[9];
      MDC_OP_REFAB: legal_prev = chan_ok_q[8];
      MDC_OP_MRW:   legal_prev = chan_ok_q[7];
      MDC_OP_MRR:   legal_prev = chan_ok_q[6];
      MDC_OP_PDE:   legal_prev = chan_ok_q[5];
      MDC_OP_PDX:   legal_prev = chan_ok_q[4];
      MDC_OP_SRE:   legal_prev = chan_ok_q[3];
      MDC_OP_SRX:   legal_prev = chan_ok_q[2];
      MDC_OP_ZQS:   legal_prev = chan_ok_q[1];
      MDC_OP_ZQL:   legal_prev = chan_ok_q[0];
      default:      legal_prev = 1'b0;
    endcase
  end

  a_slot_legal :
  assert property (@(posedge clk) disable iff (!rst_n) slot_valid |-> legal_prev)
  else $error("slot command %0d to bank %0d was not legal when picked", slot_op, slot_bank);

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_valid && !slot_maint) |-> !hold_q)
  else $error("traffic command picked under hold");

  a_read_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      (slot_valid && (slot_op == MDC_OP_RD || slot_op == MDC_OP_MRR)) |-> !rd_block_q)
  else $error("read picked while reads were blocked");

  a_init :
  assert property (@(posedge clk) disable iff (!rst_n) (pick_valid && !pick_maint && !init_done) |=> !slot_valid)
  else $error("traffic command before initialization");

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) chan_idle |-> (!slot_valid && !phy_wr_valid && !rb_wr_valid))
  else $error("channel idle with a command or data in flight");

  a_grant :
  assert property (@(posedge clk) disable iff (!rst_n) seq_mreq_grant |-> seq_mreq_valid)
  else $error("grant without a sequencer request");

  // --------------------------------------------------------------------------
  // Calibration against refresh and the PHY windows
  // --------------------------------------------------------------------------
  wire cal_zqs_grant = mreq_grant[MDC_MREQ_CALIB] && (cal_mreq_op == MDC_OP_ZQS);

  // The calibration manager sees the refresh request one cycle late
  a_zq_refresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      cal_zqs_grant && !cal_mreq_force |-> !$past(ref_mreq_want))
  else $error("ZQS picked after a cycle in which the refresh engine held a request");

  c_zq_refresh :
  cover property (@(posedge clk) disable iff (!rst_n) cal_zqs_grant && $past(ref_mreq_want, 2));

  a_window_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) (phy_upd_ack || phy_train_start) |-> !slot_valid)
  else $error("command %0d in the slot while an update or retraining window is open", slot_op);

  c_window_quiet :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(phy_upd_ack || phy_train_start));

  // A refresh at its deadline goes before calibration (Interface
  // Specification, sections 8.2 and 11.2). A paired REFAB is at its deadline
  // when either channel's refresh is and this channel can join it.
  wire ref_at_deadline = ref_mreq_want &&
      (cfg_ref_pb ? ref_mreq_force : (ref_ab_force || (ref_pair_force && ref_ab_join_ok)));

  a_ref_before_cal :
  assert property (@(posedge clk) disable iff (!rst_n) ref_at_deadline |-> !mreq_grant[MDC_MREQ_CALIB])
  else $error("calibration command %0d picked while a refresh at its deadline waited", cal_mreq_op);

  c_ref_before_cal :
  cover property (@(posedge clk) disable iff (!rst_n) ref_at_deadline && cal_mreq_valid);

  // --------------------------------------------------------------------------
  // Ready term of a paired REFAB (Interface Specification, section 12.7)
  // --------------------------------------------------------------------------
  // The power-state manager waiting for self-refresh headroom leaves the
  // channel outside power-down. Its headroom REFAB can be paired, and the
  // other channel then holds its traffic until this one is ready, so a ready
  // term withheld here stops both channels. A calibration command waits
  // behind a paired REFAB at its deadline and does not withhold it.
  wire pair_terms = ref_paired && ref_run && !(|sched_bank_open) && !(slot_valid && (slot_op == MDC_OP_ACT)) &&
      tm_refab_ok && !(cal_mreq_valid && !ref_at_deadline) && !pwr_mreq_valid && !seq_mreq_valid;

  a_pair_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pair_terms && (pwr_active || pwr_sr_prep) |-> ref_ab_ready)
  else $error("paired REFAB not ready with every bank closed and no other request waiting");

  c_pair_ready_prep :
  cover property (@(posedge clk) disable iff (!rst_n) pair_terms && pwr_sr_prep && ref_ab_ready);

  c_pair_ready_cal :
  cover property (@(posedge clk) disable iff (!rst_n) ref_ab_ready && cal_mreq_valid);

endmodule

bind mdc_chan mdc_chan_chk u_chan_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .init_done      (init_done),
    .sched_hold     (sched_hold),
    .pif_rd_block   (pif_rd_block),
    .pick_valid     (pick_valid),
    .pick_op        (pick_op),
    .pick_maint     (pick_maint),
    .slot_valid     (slot_valid),
    .slot_op        (slot_op),
    .slot_bank      (slot_bank),
    .slot_maint     (slot_maint),
    .tm_act_ok      (tm_act_ok),
    .tm_rd_ok       (tm_rd_ok),
    .tm_wr_ok       (tm_wr_ok),
    .tm_mwr_ok      (tm_mwr_ok),
    .tm_pre_ok      (tm_pre_ok),
    .tm_refpb_ok    (tm_refpb_ok),
    .tm_prea_ok     (tm_prea_ok),
    .tm_refab_ok    (tm_refab_ok),
    .tm_mrw_ok      (tm_mrw_ok),
    .tm_mrr_ok      (tm_mrr_ok),
    .tm_pde_ok      (tm_pde_ok),
    .tm_pdx_ok      (tm_pdx_ok),
    .tm_sre_ok      (tm_sre_ok),
    .tm_srx_ok      (tm_srx_ok),
    .tm_zqs_ok      (tm_zqs_ok),
    .tm_zql_ok      (tm_zql_ok),
    .chan_idle      (chan_idle),
    .phy_wr_valid   (phy_wr_valid),
    .rb_wr_valid    (rb_wr_valid),
    .seq_mreq_valid (seq_mreq_valid),
    .seq_mreq_grant (mreq_grant[MDC_MREQ_SEQ]),
    .mreq_grant     (mreq_grant),
    .ref_mreq_want  (ref_mreq_want),
    .cal_mreq_op    (cal_mreq_op),
    .cal_mreq_force (cal_mreq_force),
    .phy_upd_ack    (phy_upd_ack),
    .phy_train_start(phy_train_start),
    .ref_paired     (u_refresh.paired),
    .ref_run        (u_refresh.ref_run),
    .sched_bank_open(sched_bank_open),
    .cal_mreq_valid (cal_mreq_valid),
    .pwr_mreq_valid (pwr_mreq_valid),
    .pwr_active     (pwr_active),
    .pwr_sr_prep    (u_power.pwr_state_q == u_power.ST_SR_PREP),
    .ref_ab_ready   (ref_ab_ready),
    .cfg_ref_pb     (cfg_ref_pb),
    .ref_mreq_force (ref_mreq_force),
    .ref_ab_force   (ref_ab_force),
    .ref_pair_force (ref_pair_force),
    .ref_ab_join_ok (ref_ab_join_ok)
);
