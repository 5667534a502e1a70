// ============================================================================
// mdc_refresh_gate.v : probe shell around the mdc_refresh netlist
// ============================================================================

module mdc_refresh (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Configuration
    // ------------------------------------------------------------------------
    input wire [31:0] cfg_ctrl,
    input wire [31:0] cfg_ref0,
    input wire [31:0] cfg_ref1,
    input wire [31:0] cfg_ref_rate,
    input wire [31:0] cfg_maint_win,
    input wire        ref_tick,
    input wire [11:0] tset_refiab,
    input wire [11:0] tset_refipb,
    input wire [11:0] tset_tick,
    input wire [11:0] tset_trfcab,
    input wire [11:0] tset_trfcpb,
    input wire [ 7:0] tset_trpab,
    input wire [ 7:0] tset_trppb,
    input wire [ 7:0] tset_tpbr2pbr,
    input wire        init_done,

    // ------------------------------------------------------------------------
    // Waits of a refresh at its deadline
    // ------------------------------------------------------------------------
    input wire [ 7:0] tset_tppd,
    input wire [ 7:0] tset_tmrd,
    input wire [ 7:0] tset_tzqlat,
    input wire [ 7:0] tset_tcke,
    input wire [ 7:0] tset_txp,
    input wire [11:0] tset_txsr,

    // ------------------------------------------------------------------------
    // Progress condition
    // ------------------------------------------------------------------------
    input wire [31:0] cfg_txq,
    input wire [31:0] cfg_sched0,
    input wire [ 7:0] tset_trcd,
    input wire [ 7:0] tset_tras,
    input wire [ 7:0] tset_trc,
    input wire [ 7:0] tset_trrd,
    input wire [ 7:0] tset_tfaw,
    input wire [ 7:0] tset_tccdl,
    input wire [ 7:0] tset_trtw,
    input wire [ 7:0] tset_twtrl,
    input wire [ 7:0] tset_trtp,
    input wire [ 7:0] tset_twtp,
    input wire [ 7:0] tset_trdaact,
    input wire [ 7:0] tset_twraact,
    input wire [ 7:0] tset_tpbr2act,
    input wire [ 3:0] tset_rwin,
    input wire [ 1:0] tset_caact,
    input wire [ 1:0] tset_cacol,
    input wire [ 1:0] tset_capre,
    input wire [ 1:0] tset_caref,

    // ------------------------------------------------------------------------
    // Channel state
    // ------------------------------------------------------------------------
    input wire        chan_idle,
    input wire        port_chunk_pend,
    input wire [15:0] txq_bank_work,
    input wire [15:0] sched_bank_open,
    input wire        slot_valid,
    input wire [ 4:0] slot_op,
    input wire [ 3:0] slot_bank,
    input wire        slot_ap,
    input wire        slot_maint,
    input wire [ 1:0] slot_mreq,
    input wire        ab_ready_q,
    input wire        pwr_awake,
    input wire        tm_refab_ok,

    // ------------------------------------------------------------------------
    // Maintenance request
    // ------------------------------------------------------------------------
    output wire        mreq_valid,
    output wire [ 4:0] mreq_op,
    output wire [ 3:0] mreq_bank,
    output wire [ 7:0] mreq_mra,
    output wire [ 7:0] mreq_mrop,
    output wire        mreq_force,
    output wire [15:0] mreq_banks,
    output wire        mreq_want,

    // ------------------------------------------------------------------------
    // All-bank refresh together with the other channels
    // ------------------------------------------------------------------------
    output wire ab_want,
    output wire ab_force,
    output wire ab_ready,
    output wire ab_join_ok,
    input  wire pair_on,
    input  wire pair_want,
    input  wire pair_force,
    input  wire pair_ready,

    // ------------------------------------------------------------------------
    // MR4 results
    // ------------------------------------------------------------------------
    input wire       mrr_valid,
    input wire [1:0] mrr_mreq,
    input wire [7:0] mrr_data,
    input wire       mrr_err,

    // ------------------------------------------------------------------------
    // Headroom before a maintenance window
    // ------------------------------------------------------------------------
    input  wire       ref_prep_req,
    input  wire [7:0] ref_prep_win,
    input  wire       ref_prep_open,
    output wire       ref_prep_done,

    // ------------------------------------------------------------------------
    // Status
    // ------------------------------------------------------------------------
    output wire [2:0] st_temp_code,
    output wire       ev_temp_high,
    output wire       st_ref_unmet,
    output wire       ev_ref_unmet,
    output wire       st_prog_unmet,
    output wire       ev_prog_unmet
);

  mdc_refresh_netlist u_netlist (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_ctrl       (cfg_ctrl),
      .cfg_ref0       (cfg_ref0),
      .cfg_ref1       (cfg_ref1),
      .cfg_ref_rate   (cfg_ref_rate),
      .cfg_maint_win  (cfg_maint_win),
      .ref_tick       (ref_tick),
      .tset_refiab    (tset_refiab),
      .tset_refipb    (tset_refipb),
      .tset_tick      (tset_tick),
      .tset_trfcab    (tset_trfcab),
      .tset_trfcpb    (tset_trfcpb),
      .tset_trpab     (tset_trpab),
      .tset_trppb     (tset_trppb),
      .tset_tpbr2pbr  (tset_tpbr2pbr),
      .init_done      (init_done),
      .tset_tppd      (tset_tppd),
      .tset_tmrd      (tset_tmrd),
      .tset_tzqlat    (tset_tzqlat),
      .tset_tcke      (tset_tcke),
      .tset_txp       (tset_txp),
      .tset_txsr      (tset_txsr),
      .cfg_txq        (cfg_txq),
      .cfg_sched0     (cfg_sched0),
      .tset_trcd      (tset_trcd),
      .tset_tras      (tset_tras),
      .tset_trc       (tset_trc),
      .tset_trrd      (tset_trrd),
      .tset_tfaw      (tset_tfaw),
      .tset_tccdl     (tset_tccdl),
      .tset_trtw      (tset_trtw),
      .tset_twtrl     (tset_twtrl),
      .tset_trtp      (tset_trtp),
      .tset_twtp      (tset_twtp),
      .tset_trdaact   (tset_trdaact),
      .tset_twraact   (tset_twraact),
      .tset_tpbr2act  (tset_tpbr2act),
      .tset_rwin      (tset_rwin),
      .tset_caact     (tset_caact),
      .tset_cacol     (tset_cacol),
      .tset_capre     (tset_capre),
      .tset_caref     (tset_caref),
      .chan_idle      (chan_idle),
      .port_chunk_pend(port_chunk_pend),
      .txq_bank_work  (txq_bank_work),
      .sched_bank_open(sched_bank_open),
      .slot_valid     (slot_valid),
      .slot_op        (slot_op),
      .slot_bank      (slot_bank),
      .slot_ap        (slot_ap),
      .slot_maint     (slot_maint),
      .slot_mreq      (slot_mreq),
      .ab_ready_q     (ab_ready_q),
      .pwr_awake      (pwr_awake),
      .tm_refab_ok    (tm_refab_ok),
      .mreq_valid     (mreq_valid),
      .mreq_op        (mreq_op),
      .mreq_bank      (mreq_bank),
      .mreq_mra       (mreq_mra),
      .mreq_mrop      (mreq_mrop),
      .mreq_force     (mreq_force),
      .mreq_banks     (mreq_banks),
      .mreq_want      (mreq_want),
      .ab_want        (ab_want),
      .ab_force       (ab_force),
      .ab_ready       (ab_ready),
      .ab_join_ok     (ab_join_ok),
      .pair_on        (pair_on),
      .pair_want      (pair_want),
      .pair_force     (pair_force),
      .pair_ready     (pair_ready),
      .mrr_valid      (mrr_valid),
      .mrr_mreq       (mrr_mreq),
      .mrr_data       (mrr_data),
      .mrr_err        (mrr_err),
      .ref_prep_req   (ref_prep_req),
      .ref_prep_win   (ref_prep_win),
      .ref_prep_open  (ref_prep_open),
      .ref_prep_done  (ref_prep_done),
      .st_temp_code   (st_temp_code),
      .ev_temp_high   (ev_temp_high),
      .st_ref_unmet   (st_ref_unmet),
      .ev_ref_unmet   (ev_ref_unmet),
      .st_prog_unmet  (st_prog_unmet),
      .ev_prog_unmet  (ev_prog_unmet)
  );

  // ==========================================================================
  // State read by the checkers and tests
  // ==========================================================================
  // The netlist keeps no net for a flop output, so flop state is rebuilt from
  // the flops, whose QN output is the inverse of the state.
  wire paired = u_netlist.paired;
  wire ref_run = u_netlist.ref_run;
  wire ref_due_q = ~u_netlist.\ref_due_q$_DFF_PN0_ .QN;
  wire signed [7:0] ref_debt_q = ~{
      u_netlist.\ref_debt_q[7]$_DFFE_PN0P_ .QN,
      u_netlist.\ref_debt_q[6]$_DFFE_PN0P_ .QN,
      u_netlist.\ref_debt_q[5]$_DFFE_PN0P_ .QN,
      u_netlist.\ref_debt_q[4]$_DFFE_PN0P_ .QN,
      u_netlist.\ref_debt_q[3]$_DFFE_PN0P_ .QN,
      u_netlist.\ref_debt_q[2]$_DFFE_PN0P_ .QN,
      u_netlist.\ref_debt_q[1]$_DFFE_PN0P_ .QN,
      u_netlist.\ref_debt_q[0]$_DFFE_PN0P_ .QN
  };

endmodule
