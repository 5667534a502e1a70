// ============================================================================
// mdc_timing_chk.sv : bank timing engine release checker
// ============================================================================

module mdc_timing_chk #(
    parameter CNT_W    = 12,
    parameter SET_W    = 512,
    parameter DIST_W   = 14,
    parameter SYMBOLIC = 0
) (
    input wire             clk,
    input wire             rst_n,
    input wire [SET_W-1:0] tset_active,
    input wire             tset_swap,
    input wire             cfg_bank16,
    input wire             cfg_refpb_faw,
    input wire             slot_valid,
    input wire [4:0]       slot_op,
    input wire [3:0]       slot_bank,
    input wire             slot_ap,
    input wire [15:0]      tm_act_ok,
    input wire [15:0]      tm_rd_ok,
    input wire [15:0]      tm_wr_ok,
    input wire [15:0]      tm_mwr_ok,
    input wire [15:0]      tm_pre_ok,
    input wire [15:0]      tm_refpb_ok,
    input wire             tm_prea_ok,
    input wire             tm_refab_ok,
    input wire             tm_mrw_ok,
    input wire             tm_mrr_ok,
    input wire             tm_pde_ok,
    input wire             tm_pdx_ok,
    input wire             tm_sre_ok,
    input wire             tm_srx_ok,
    input wire             tm_zqs_ok,
    input wire             tm_zql_ok,
    input wire             tm_idle,
    input wire [3:0]       check_bank
);

`include "mdc_defs.vh"
`include "mdc_tset.vh"

  // Under FORMAL every property is an immediate assertion and the set is held
  // constant by the harness, so no spacing needs to be captured.
`ifdef FORMAL
`define MDC_TIMING_CHECK(name, cond, prop) \
  always @(*) begin \
    if (rst_n && (cond)) name: assert (prop); \
  end
`else
`define MDC_TIMING_CHECK(name, cond, prop) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (cond) |-> (prop));
`endif

  // One rule: cycles since the last earlier command and its spacing
`ifdef FORMAL
`define MDC_TIMING_RULE(tag, event, value) \
  reg  [DIST_W-1:0] tag``_dist_q; \
  wire [DIST_W:0]   tag``_gap = (event) ? {1'b0, DIST_ONE} : {1'b0, tag``_dist_q} + 1'b1; \
  wire              tag``_met = (tag``_gap >= (value)); \
  always @(posedge clk or negedge rst_n) begin \
    if (!rst_n) tag``_dist_q <= DIST_MAX; \
    else tag``_dist_q <= (event) ? DIST_ONE : (tag``_dist_q == DIST_MAX) ? DIST_MAX : tag``_dist_q + 1'b1; \
  end
`else
`define MDC_TIMING_RULE(tag, event, value) \
  reg  [DIST_W-1:0] tag``_dist_q; \
  reg  [11:0]       tag``_spacing_q; \
  wire [DIST_W:0]   tag``_gap = (event) ? {1'b0, DIST_ONE} : {1'b0, tag``_dist_q} + 1'b1; \
  wire [11:0]       tag``_spacing = (event) ? (value) : tag``_spacing_q; \
  wire              tag``_met = (tag``_gap >= tag``_spacing); \
  always @(posedge clk or negedge rst_n) begin \
    if (!rst_n) begin \
      tag``_dist_q    <= DIST_MAX; \
      tag``_spacing_q <= 12'd0; \
    end else begin \
      tag``_dist_q <= (event) ? DIST_ONE : (tag``_dist_q == DIST_MAX) ? DIST_MAX : tag``_dist_q + 1'b1; \
      if (event) tag``_spacing_q <= (value); \
    end \
  end
`endif

  localparam NUM_CHECK = SYMBOLIC ? 1 : MDC_NUM_BANKS;
  localparam [DIST_W-1:0] DIST_MAX = {DIST_W{1'b1}};
  localparam [DIST_W-1:0] DIST_ONE = {{(DIST_W - 1) {1'b0}}, 1'b1};

  function [11:0] ca_spacing;
    input [11:0] value;
    begin
      ca_spacing = (value == 12'd0) ? 12'd1 : value;
    end
  endfunction

  // ==========================================================================
  // Current set
  // ==========================================================================

  wire [11:0] t_rcd = {4'd0, tset_active[TS_TRCD_LSB+:TS_TRCD_W]};
  wire [11:0] t_ras = {4'd0, tset_active[TS_TRAS_LSB+:TS_TRAS_W]};
  wire [11:0] t_rc = {4'd0, tset_active[TS_TRC_LSB+:TS_TRC_W]};
  wire [11:0] t_rppb = {4'd0, tset_active[TS_TRPPB_LSB+:TS_TRPPB_W]};
  wire [11:0] t_rpab = {4'd0, tset_active[TS_TRPAB_LSB+:TS_TRPAB_W]};
  wire [11:0] t_rrd = {4'd0, tset_active[TS_TRRD_LSB+:TS_TRRD_W]};
  wire [11:0] t_faw = {4'd0, tset_active[TS_TFAW_LSB+:TS_TFAW_W]};
  wire [11:0] t_ppd = {4'd0, tset_active[TS_TPPD_LSB+:TS_TPPD_W]};
  wire [11:0] t_ccdl = {4'd0, tset_active[TS_TCCDL_LSB+:TS_TCCDL_W]};
  wire [11:0] t_ccds = {4'd0, tset_active[TS_TCCDS_LSB+:TS_TCCDS_W]};
  wire [11:0] t_ccdmw = {4'd0, tset_active[TS_TCCDMW_LSB+:TS_TCCDMW_W]};
  wire [11:0] t_rtw = {4'd0, tset_active[TS_TRTW_LSB+:TS_TRTW_W]};
  wire [11:0] t_wtrl = {4'd0, tset_active[TS_TWTRL_LSB+:TS_TWTRL_W]};
  wire [11:0] t_wtrs = {4'd0, tset_active[TS_TWTRS_LSB+:TS_TWTRS_W]};
  wire [11:0] t_rtp = {4'd0, tset_active[TS_TRTP_LSB+:TS_TRTP_W]};
  wire [11:0] t_wtp = {4'd0, tset_active[TS_TWTP_LSB+:TS_TWTP_W]};
  wire [11:0] t_rdaact = {4'd0, tset_active[TS_TRDAACT_LSB+:TS_TRDAACT_W]};
  wire [11:0] t_wraact = {4'd0, tset_active[TS_TWRAACT_LSB+:TS_TWRAACT_W]};
  wire [11:0] t_mrw = {4'd0, tset_active[TS_TMRW_LSB+:TS_TMRW_W]};
  wire [11:0] t_mrd = {4'd0, tset_active[TS_TMRD_LSB+:TS_TMRD_W]};
  wire [11:0] t_rfcab = tset_active[TS_TRFCAB_LSB+:TS_TRFCAB_W];
  wire [11:0] t_rfcpb = tset_active[TS_TRFCPB_LSB+:TS_TRFCPB_W];
  wire [11:0] t_pbr2pbr = {4'd0, tset_active[TS_TPBR2PBR_LSB+:TS_TPBR2PBR_W]};
  wire [11:0] t_pbr2act = {4'd0, tset_active[TS_TPBR2ACT_LSB+:TS_TPBR2ACT_W]};
  wire [11:0] t_xp = {4'd0, tset_active[TS_TXP_LSB+:TS_TXP_W]};
  wire [11:0] t_cke = {4'd0, tset_active[TS_TCKE_LSB+:TS_TCKE_W]};
  wire [11:0] t_sr = {4'd0, tset_active[TS_TSR_LSB+:TS_TSR_W]};
  wire [11:0] t_xsr = tset_active[TS_TXSR_LSB+:TS_TXSR_W];
  wire [11:0] t_zqlat = {4'd0, tset_active[TS_TZQLAT_LSB+:TS_TZQLAT_W]};
  wire [11:0] t_zqcal = tset_active[TS_TZQCAL_LSB+:TS_TZQCAL_W];
  wire [11:0] t_caact = ca_spacing({10'd0, tset_active[TS_CAACT_LSB+:TS_CAACT_W]});
  wire [11:0] t_cacol = ca_spacing({10'd0, tset_active[TS_CACOL_LSB+:TS_CACOL_W]});
  wire [11:0] t_capre = ca_spacing({10'd0, tset_active[TS_CAPRE_LSB+:TS_CAPRE_W]});
  wire [11:0] t_caref = ca_spacing({10'd0, tset_active[TS_CAREF_LSB+:TS_CAREF_W]});
  wire [11:0] t_camr = ca_spacing({10'd0, tset_active[TS_CAMR_LSB+:TS_CAMR_W]});
  wire [11:0] t_caoth = ca_spacing({10'd0, tset_active[TS_CAOTH_LSB+:TS_CAOTH_W]});
  wire [11:0] t_faw_rrd = cfg_refpb_faw ? t_rrd : 12'd0;
  wire [11:0] t_rwin = {8'd0, tset_active[TS_RWIN_LSB+:TS_RWIN_W]};
  wire [11:0] t_read = (t_rwin == 12'd0) ? 12'd2 : t_rwin + 12'd1;

  // ==========================================================================
  // Slot decode
  // ==========================================================================

  wire is_act = slot_valid && (slot_op == MDC_OP_ACT);
  wire is_rd = slot_valid && (slot_op == MDC_OP_RD);
  wire is_wr = slot_valid && ((slot_op == MDC_OP_WR) || (slot_op == MDC_OP_MWR));
  wire is_pre = slot_valid && (slot_op == MDC_OP_PRE);
  wire is_prea = slot_valid && (slot_op == MDC_OP_PREA);
  wire is_refab = slot_valid && (slot_op == MDC_OP_REFAB);
  wire is_refpb = slot_valid && (slot_op == MDC_OP_REFPB);
  wire is_mr = slot_valid && ((slot_op == MDC_OP_MRW) || (slot_op == MDC_OP_MRR));
  wire is_mrr = slot_valid && (slot_op == MDC_OP_MRR);
  wire is_pde = slot_valid && (slot_op == MDC_OP_PDE);
  wire is_pdx = slot_valid && (slot_op == MDC_OP_PDX);
  wire is_sre = slot_valid && (slot_op == MDC_OP_SRE);
  wire is_srx = slot_valid && (slot_op == MDC_OP_SRX);
  wire is_zqs = slot_valid && (slot_op == MDC_OP_ZQS);
  wire is_zql = slot_valid && (slot_op == MDC_OP_ZQL);
  wire is_rda = is_rd && slot_ap;
  wire is_wra = is_wr && slot_ap;
  wire is_push = is_act || (is_refpb && cfg_refpb_faw);


  // ==========================================================================
  // Channel rules
  // ==========================================================================

  `MDC_TIMING_RULE(prea_rpab, is_prea, t_rpab)
  `MDC_TIMING_RULE(rd_rtw, is_rd, t_rtw)
  `MDC_TIMING_RULE(pre_ppd, is_pre || is_prea, t_ppd)
  `MDC_TIMING_RULE(refpb_pbr2pbr, is_refpb, t_pbr2pbr)
  `MDC_TIMING_RULE(pre_rppb, is_pre, t_rppb)
  `MDC_TIMING_RULE(rda_any, is_rda, t_rdaact)
  `MDC_TIMING_RULE(wra_any, is_wra, t_wraact)
  `MDC_TIMING_RULE(refpb_rfcpb, is_refpb, t_rfcpb)
  `MDC_TIMING_RULE(pde_cke, is_pde, t_cke)
  `MDC_TIMING_RULE(sre_sr, is_sre, t_sr)
  `MDC_TIMING_RULE(zqs_zqcal, is_zqs, t_zqcal)
  `MDC_TIMING_RULE(mr_mrw, is_mr, t_mrw)
  `MDC_TIMING_RULE(mr_mrd, is_mr, t_mrd)
  `MDC_TIMING_RULE(ca_act, is_act, t_caact)
  `MDC_TIMING_RULE(ca_col, is_rd || is_wr, t_cacol)
  `MDC_TIMING_RULE(ca_pre, is_pre || is_prea, t_capre)
  `MDC_TIMING_RULE(ca_ref, is_refab || is_refpb, t_caref)
  `MDC_TIMING_RULE(ca_mr, is_mr, t_camr)
  `MDC_TIMING_RULE(ca_oth, is_pde || is_pdx || is_sre || is_srx || is_zqs || is_zql, t_caoth)
  `MDC_TIMING_RULE(refab_rfcab, is_refab, t_rfcab)
  `MDC_TIMING_RULE(pdx_xp, is_pdx, t_xp)
  `MDC_TIMING_RULE(srx_xsr, is_srx, t_xsr)
  `MDC_TIMING_RULE(zql_zqlat, is_zql, t_zqlat)
  `MDC_TIMING_RULE(read_gap, is_rd || is_mrr, t_read)

  // Rules every command obeys, and every command except MRW and MRR
  wire any_met = ca_act_met && ca_col_met && ca_pre_met && ca_ref_met && ca_mr_met &&
                 ca_oth_met && refab_rfcab_met && pdx_xp_met && srx_xsr_met && zql_zqlat_met;
  wire common_met = any_met && mr_mrd_met;

  // ==========================================================================
  // Four-activate window
  // ==========================================================================

  // Entry 0 is the most recent activate
  reg  [DIST_W-1:0] push0_dist_q;
  reg  [DIST_W-1:0] push1_dist_q;
  reg  [DIST_W-1:0] push2_dist_q;
  reg  [DIST_W-1:0] push3_dist_q;
  reg  [      11:0] push2_spacing_q;
  reg  [      11:0] push1_spacing_q;
  reg  [      11:0] push0_spacing_q;
  reg  [      11:0] push3_spacing_q;
  wire [DIST_W-1:0] push0_next = (push0_dist_q == DIST_MAX) ? DIST_MAX : push0_dist_q + 1'b1;
  wire [DIST_W-1:0] push1_next = (push1_dist_q == DIST_MAX) ? DIST_MAX : push1_dist_q + 1'b1;
  wire [DIST_W-1:0] push2_next = (push2_dist_q == DIST_MAX) ? DIST_MAX : push2_dist_q + 1'b1;
  wire [DIST_W-1:0] push3_next = (push3_dist_q == DIST_MAX) ? DIST_MAX : push3_dist_q + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push0_dist_q    <= DIST_MAX;
      push1_dist_q    <= DIST_MAX;
      push2_dist_q    <= DIST_MAX;
      push3_dist_q    <= DIST_MAX;
      push0_spacing_q <= 12'd0;
      push1_spacing_q <= 12'd0;
      push2_spacing_q <= 12'd0;
      push3_spacing_q <= 12'd0;
    end else if (is_push) begin
      push0_dist_q    <= DIST_ONE;
      push1_dist_q    <= push0_next;
      push2_dist_q    <= push1_next;
      push3_dist_q    <= push2_next;
      push0_spacing_q <= t_faw;
      push1_spacing_q <= push0_spacing_q;
      push2_spacing_q <= push1_spacing_q;
      push3_spacing_q <= push2_spacing_q;
    end else begin
      push0_dist_q <= push0_next;
      push1_dist_q <= push1_next;
      push2_dist_q <= push2_next;
      push3_dist_q <= push3_next;
    end
  end

  // The slot activate, if any, is the most recent one
  wire [DIST_W:0] faw_gap = is_push ? {1'b0, push2_dist_q} + 1'b1 :
                                      {1'b0, push3_dist_q} + 1'b1;
`ifdef FORMAL
  wire [11:0] faw_spacing = t_faw;
`else
  wire [11:0] faw_spacing = is_push ? push2_spacing_q : push3_spacing_q;
`endif
  wire faw_met = (faw_gap >= faw_spacing);

  // ==========================================================================
  // Power-down and self-refresh state
  // ==========================================================================

  reg  pd_q;
  reg  sr_q;
  wire pd_now = is_pde || (pd_q && !is_pdx);
  wire sr_now = is_sre || (sr_q && !is_srx);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pd_q <= 1'b0;
      sr_q <= 1'b0;
    end else begin
      pd_q <= pd_now;
      sr_q <= sr_now;
    end
  end

  wire other_ok = (|tm_act_ok) || (|tm_rd_ok) || (|tm_wr_ok) || (|tm_mwr_ok) ||
                  (|tm_pre_ok) || (|tm_refpb_ok) || tm_prea_ok || tm_refab_ok ||
                  tm_mrw_ok || tm_mrr_ok || tm_pde_ok || tm_sre_ok || tm_zqs_ok || tm_zql_ok;

  `MDC_TIMING_CHECK(a_state_other, other_ok, !pd_now && !sr_now)
  `MDC_TIMING_CHECK(a_state_pdx, tm_pdx_ok, pd_now)
  `MDC_TIMING_CHECK(a_state_srx, tm_srx_ok, sr_now)
  `MDC_TIMING_CHECK(a_state_pdx_sr, tm_pdx_ok, !sr_now)
  `MDC_TIMING_CHECK(a_state_srx_pd, tm_srx_ok, !pd_now)

  // ==========================================================================
  // Per-bank rules
  // ==========================================================================

  genvar index;
  generate
    for (index = 0; index < NUM_CHECK; index = index + 1) begin : g_bank
      localparam [3:0] BANK_INDEX = index;
      wire [3:0] bank = SYMBOLIC ? check_bank : BANK_INDEX;
      wire same = (slot_bank == bank);
      wire in_group = (slot_bank[3:2] == bank[3:2]);
      wire in_pair = (slot_bank[2:0] == bank[2:0]);
      `MDC_TIMING_RULE(act_rc, is_act && same, t_rc)
      `MDC_TIMING_RULE(act_rrd, is_act && !same, t_rrd)
      `MDC_TIMING_RULE(pre_rppb, is_pre && same, t_rppb)
      `MDC_TIMING_RULE(rda_act, is_rda && same, t_rdaact)
      `MDC_TIMING_RULE(wra_act, is_wra && same, t_wraact)
      `MDC_TIMING_RULE(refpb_rfcpb, is_refpb && in_pair, t_rfcpb)
      `MDC_TIMING_RULE(refpb_pbr2act, is_refpb && !in_pair, t_pbr2act)
      `MDC_TIMING_RULE(refpb_rrd, is_refpb && !in_pair, t_faw_rrd)
      `MDC_TIMING_RULE(act_rcd, is_act && same, t_rcd)
      `MDC_TIMING_RULE(rd_near, is_rd && in_group, cfg_bank16 ? t_ccds : t_ccdl)
      `MDC_TIMING_RULE(rd_far, is_rd && !in_group, t_ccds)
      `MDC_TIMING_RULE(wr_wtr_near, is_wr && in_group, cfg_bank16 ? t_wtrs : t_wtrl)
      `MDC_TIMING_RULE(wr_wtr_far, is_wr && !in_group, t_wtrs)
      `MDC_TIMING_RULE(wr_near, is_wr && in_group, cfg_bank16 ? t_ccds : t_ccdl)
      `MDC_TIMING_RULE(wr_far, is_wr && !in_group, t_ccds)
      `MDC_TIMING_RULE(wr_ccdmw, is_wr && same, t_ccdmw)
      `MDC_TIMING_RULE(act_ras, is_act && same, t_ras)
      `MDC_TIMING_RULE(rd_rtp, is_rd && same, t_rtp)
      `MDC_TIMING_RULE(rda_pre, is_rda && same, t_rdaact)
      `MDC_TIMING_RULE(wr_wtp, is_wr && same, t_wtp)
      `MDC_TIMING_RULE(wra_pre, is_wra && same, t_wraact)
      `MDC_TIMING_RULE(pre_pair, is_pre && in_pair, t_rppb)
      `MDC_TIMING_RULE(rda_pair, is_rda && in_pair, t_rdaact)
      `MDC_TIMING_RULE(wra_pair, is_wra && in_pair, t_wraact)
      `MDC_TIMING_RULE(refpb_far, is_refpb && !in_pair, t_faw_rrd)
      `MDC_TIMING_RULE(act_far, is_act && !in_pair, t_faw_rrd)

      wire act_met = act_rc_met && act_rrd_met && pre_rppb_met && rda_act_met && wra_act_met &&
                     refpb_rfcpb_met && refpb_pbr2act_met && refpb_rrd_met;
      wire rd_met = act_rcd_met && rd_near_met && rd_far_met && wr_wtr_near_met && wr_wtr_far_met;
      wire wr_met = act_rcd_met && wr_near_met && wr_far_met && rd_rtw_met;
      wire pre_met = act_ras_met && rd_rtp_met && rda_pre_met && wr_wtp_met && wra_pre_met;
      wire refpb_met = pre_pair_met && rda_pair_met && wra_pair_met && refpb_far_met && act_far_met;

      `MDC_TIMING_CHECK(a_act, tm_act_ok[bank], common_met && act_met && prea_rpab_met && faw_met)
      `MDC_TIMING_CHECK(a_rd, tm_rd_ok[bank], common_met && rd_met && read_gap_met)
      `MDC_TIMING_CHECK(a_wr, tm_wr_ok[bank], common_met && wr_met)
      `MDC_TIMING_CHECK(a_mwr, tm_mwr_ok[bank], common_met && wr_met && wr_ccdmw_met)
      `MDC_TIMING_CHECK(a_pre, tm_pre_ok[bank], common_met && pre_met && pre_ppd_met)
      `MDC_TIMING_CHECK(a_prea, tm_prea_ok, common_met && pre_met && pre_ppd_met)
      `MDC_TIMING_CHECK(a_refpb, tm_refpb_ok[bank], common_met && refpb_met && prea_rpab_met && refpb_pbr2pbr_met && (!cfg_refpb_faw || faw_met))
    end
  endgenerate

  // ==========================================================================
  // Channel commands
  // ==========================================================================

  `MDC_TIMING_CHECK(a_refab, tm_refab_ok, common_met && pre_rppb_met && rda_any_met && wra_any_met && refpb_rfcpb_met && prea_rpab_met)
  `MDC_TIMING_CHECK(a_sre, tm_sre_ok, common_met && pre_rppb_met && prea_rpab_met)
  `MDC_TIMING_CHECK(a_sre_ap, tm_sre_ok, rda_any_met && wra_any_met)
  `MDC_TIMING_CHECK(a_pdx, tm_pdx_ok, common_met && pde_cke_met)
  `MDC_TIMING_CHECK(a_srx, tm_srx_ok, common_met && sre_sr_met)
  `MDC_TIMING_CHECK(a_zql, tm_zql_ok, common_met && zqs_zqcal_met)
  `MDC_TIMING_CHECK(a_mrw, tm_mrw_ok, any_met && mr_mrw_met && pre_rppb_met && prea_rpab_met)
  `MDC_TIMING_CHECK(a_mrr, tm_mrr_ok, any_met && mr_mrw_met && read_gap_met)
  `MDC_TIMING_CHECK(a_pde, tm_pde_ok, common_met)
  `MDC_TIMING_CHECK(a_zqs, tm_zqs_ok, common_met)

`ifndef FORMAL
  // ==========================================================================
  // Swap contract and idle
  // ==========================================================================

  a_swap_gap: assert property (@(posedge clk) disable iff (!rst_n)
      tset_swap |-> !slot_valid ##1 !slot_valid[*4]);

  // Nothing may be pending once the engine reports idle
  a_idle_free: assert property (@(posedge clk) disable iff (!rst_n)
      tm_idle && !pd_q && !sr_q |-> (&tm_act_ok) && (&tm_rd_ok) && (&tm_wr_ok) &&
      (&tm_mwr_ok) && (&tm_pre_ok) && (&tm_refpb_ok) && tm_prea_ok && tm_refab_ok &&
      tm_mrw_ok && tm_mrr_ok && tm_pde_ok && tm_sre_ok && tm_zqs_ok && tm_zql_ok);
`endif

`undef MDC_TIMING_CHECK
`undef MDC_TIMING_RULE

endmodule

`ifndef FORMAL
bind mdc_timing mdc_timing_chk #(
    .CNT_W(CNT_W),
    .SET_W(SET_W)
) u_mdc_timing_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .tset_active  (tset_active),
    .tset_swap    (tset_swap),
    .cfg_bank16   (cfg_bank16),
    .cfg_refpb_faw(cfg_refpb_faw),
    .slot_valid   (slot_valid),
    .slot_op      (slot_op),
    .slot_bank    (slot_bank),
    .slot_ap      (slot_ap),
    .tm_act_ok    (tm_act_ok),
    .tm_rd_ok     (tm_rd_ok),
    .tm_wr_ok     (tm_wr_ok),
    .tm_mwr_ok    (tm_mwr_ok),
    .tm_pre_ok    (tm_pre_ok),
    .tm_refpb_ok  (tm_refpb_ok),
    .tm_prea_ok   (tm_prea_ok),
    .tm_refab_ok  (tm_refab_ok),
    .tm_mrw_ok    (tm_mrw_ok),
    .tm_mrr_ok    (tm_mrr_ok),
    .tm_pde_ok    (tm_pde_ok),
    .tm_pdx_ok    (tm_pdx_ok),
    .tm_sre_ok    (tm_sre_ok),
    .tm_srx_ok    (tm_srx_ok),
    .tm_zqs_ok    (tm_zqs_ok),
    .tm_zql_ok    (tm_zql_ok),
    .tm_idle      (tm_idle),
    .check_bank   (4'd0)
);
`endif
