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

  // Under FORMAL every property is one expression and the set is held
  // constant by the harness, so no spacing needs to be captured.
`ifdef FORMAL
`define MDC_TIMING_CHECK(name, cond, prop) \
  name: assert property (@(posedge clk) !rst_n || !(cond) || (prop));
`else
`define MDC_TIMING_CHECK(name, cond, prop) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (cond) |-> (prop));
`endif

  localparam NUM_CHECK = SYMBOLIC ? 1 : MDC_NUM_BANKS;
  localparam [DIST_W-1:0] DIST_MAX = {DIST_W{1'b1}};
  localparam [DIST_W-1:0] DIST_ONE = {{(DIST_W - 1) {1'b0}}, 1'b1};

  function [11:0] field;
    input [SET_W-1:0] tset;
    input integer lsb;
    input integer width;
    integer i;
    begin
      field = 12'd0;
      for (i = 0; i < width; i = i + 1) field[i] = tset[lsb+i];
    end
  endfunction

  function [11:0] ca_spacing;
    input [11:0] value;
    begin
      ca_spacing = (value == 12'd0) ? 12'd1 : value;
    end
  endfunction

  // ==========================================================================
  // Current set
  // ==========================================================================

  wire [11:0] t_rcd = field(tset_active, TS_TRCD_LSB, TS_TRCD_W);
  wire [11:0] t_ras = field(tset_active, TS_TRAS_LSB, TS_TRAS_W);
  wire [11:0] t_rc = field(tset_active, TS_TRC_LSB, TS_TRC_W);
  wire [11:0] t_rppb = field(tset_active, TS_TRPPB_LSB, TS_TRPPB_W);
  wire [11:0] t_rpab = field(tset_active, TS_TRPAB_LSB, TS_TRPAB_W);
  wire [11:0] t_rrd = field(tset_active, TS_TRRD_LSB, TS_TRRD_W);
  wire [11:0] t_faw = field(tset_active, TS_TFAW_LSB, TS_TFAW_W);
  wire [11:0] t_ppd = field(tset_active, TS_TPPD_LSB, TS_TPPD_W);
  wire [11:0] t_ccdl = field(tset_active, TS_TCCDL_LSB, TS_TCCDL_W);
  wire [11:0] t_ccds = field(tset_active, TS_TCCDS_LSB, TS_TCCDS_W);
  wire [11:0] t_ccdmw = field(tset_active, TS_TCCDMW_LSB, TS_TCCDMW_W);
  wire [11:0] t_rtw = field(tset_active, TS_TRTW_LSB, TS_TRTW_W);
  wire [11:0] t_wtrl = field(tset_active, TS_TWTRL_LSB, TS_TWTRL_W);
  wire [11:0] t_wtrs = field(tset_active, TS_TWTRS_LSB, TS_TWTRS_W);
  wire [11:0] t_rtp = field(tset_active, TS_TRTP_LSB, TS_TRTP_W);
  wire [11:0] t_wtp = field(tset_active, TS_TWTP_LSB, TS_TWTP_W);
  wire [11:0] t_rdaact = field(tset_active, TS_TRDAACT_LSB, TS_TRDAACT_W);
  wire [11:0] t_wraact = field(tset_active, TS_TWRAACT_LSB, TS_TWRAACT_W);
  wire [11:0] t_mrw = field(tset_active, TS_TMRW_LSB, TS_TMRW_W);
  wire [11:0] t_mrd = field(tset_active, TS_TMRD_LSB, TS_TMRD_W);
  wire [11:0] t_rfcab = field(tset_active, TS_TRFCAB_LSB, TS_TRFCAB_W);
  wire [11:0] t_rfcpb = field(tset_active, TS_TRFCPB_LSB, TS_TRFCPB_W);
  wire [11:0] t_pbr2pbr = field(tset_active, TS_TPBR2PBR_LSB, TS_TPBR2PBR_W);
  wire [11:0] t_pbr2act = field(tset_active, TS_TPBR2ACT_LSB, TS_TPBR2ACT_W);
  wire [11:0] t_xp = field(tset_active, TS_TXP_LSB, TS_TXP_W);
  wire [11:0] t_cke = field(tset_active, TS_TCKE_LSB, TS_TCKE_W);
  wire [11:0] t_sr = field(tset_active, TS_TSR_LSB, TS_TSR_W);
  wire [11:0] t_xsr = field(tset_active, TS_TXSR_LSB, TS_TXSR_W);
  wire [11:0] t_zqlat = field(tset_active, TS_TZQLAT_LSB, TS_TZQLAT_W);
  wire [11:0] t_zqcal = field(tset_active, TS_TZQCAL_LSB, TS_TZQCAL_W);
  wire [11:0] t_caact = ca_spacing(field(tset_active, TS_CAACT_LSB, TS_CAACT_W));
  wire [11:0] t_cacol = ca_spacing(field(tset_active, TS_CACOL_LSB, TS_CACOL_W));
  wire [11:0] t_capre = ca_spacing(field(tset_active, TS_CAPRE_LSB, TS_CAPRE_W));
  wire [11:0] t_caref = ca_spacing(field(tset_active, TS_CAREF_LSB, TS_CAREF_W));
  wire [11:0] t_camr = ca_spacing(field(tset_active, TS_CAMR_LSB, TS_CAMR_W));
  wire [11:0] t_caoth = ca_spacing(field(tset_active, TS_CAOTH_LSB, TS_CAOTH_W));
  wire [11:0] t_faw_rrd = cfg_refpb_faw ? t_rrd : 12'd0;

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
  wire is_pde = slot_valid && (slot_op == MDC_OP_PDE);
  wire is_pdx = slot_valid && (slot_op == MDC_OP_PDX);
  wire is_sre = slot_valid && (slot_op == MDC_OP_SRE);
  wire is_srx = slot_valid && (slot_op == MDC_OP_SRX);
  wire is_zqs = slot_valid && (slot_op == MDC_OP_ZQS);
  wire is_zql = slot_valid && (slot_op == MDC_OP_ZQL);
  wire is_known = is_act || is_rd || is_wr || is_pre || is_prea || is_refab || is_refpb ||
                  is_mr || is_pde || is_pdx || is_sre || is_srx || is_zqs || is_zql;
  wire is_rda = is_rd && slot_ap;
  wire is_wra = is_wr && slot_ap;
  wire is_push = is_act || (is_refpb && cfg_refpb_faw);

  reg [11:0] t_class;

  always @(*) begin
    t_class = t_caoth;
    if (is_act) t_class = t_caact;
    if (is_rd || is_wr) t_class = t_cacol;
    if (is_pre || is_prea) t_class = t_capre;
    if (is_refab || is_refpb) t_class = t_caref;
    if (is_mr) t_class = t_camr;
  end

  // ==========================================================================
  // Channel rules
  // ==========================================================================

  localparam NUM_CHAN = 18;

  reg  [NUM_CHAN-1:0] chan_event;
  reg  [        11:0] chan_spacing [0:NUM_CHAN-1];
  wire [NUM_CHAN-1:0] chan_met;

  always @(*) begin
    chan_event[0]    = is_prea;
    chan_spacing[0]  = t_rpab;
    chan_event[1]    = is_rd;
    chan_spacing[1]  = t_rtw;
    chan_event[2]    = is_pre || is_prea;
    chan_spacing[2]  = t_ppd;
    chan_event[3]    = is_refpb;
    chan_spacing[3]  = t_pbr2pbr;
    chan_event[4]    = is_pre;
    chan_spacing[4]  = t_rppb;
    chan_event[5]    = is_rda;
    chan_spacing[5]  = t_rdaact;
    chan_event[6]    = is_wra;
    chan_spacing[6]  = t_wraact;
    chan_event[7]    = is_refpb;
    chan_spacing[7]  = t_rfcpb;
    chan_event[8]    = is_pde;
    chan_spacing[8]  = t_cke;
    chan_event[9]    = is_sre;
    chan_spacing[9]  = t_sr;
    chan_event[10]   = is_zqs;
    chan_spacing[10] = t_zqcal;
    chan_event[11]   = is_mr;
    chan_spacing[11] = t_mrw;
    chan_event[12]   = is_mr;
    chan_spacing[12] = t_mrd;
    chan_event[13]   = is_known;
    chan_spacing[13] = t_class;
    chan_event[14]   = is_refab;
    chan_spacing[14] = t_rfcab;
    chan_event[15]   = is_pdx;
    chan_spacing[15] = t_xp;
    chan_event[16]   = is_srx;
    chan_spacing[16] = t_xsr;
    chan_event[17]   = is_zql;
    chan_spacing[17] = t_zqlat;
  end

  genvar rule;
  generate
    for (rule = 0; rule < NUM_CHAN; rule = rule + 1) begin : g_chan
      reg [DIST_W-1:0] dist_q;
      reg [11:0] spacing_q;
      wire [DIST_W:0] gap = chan_event[rule] ? {1'b0, DIST_ONE} : {1'b0, dist_q} + 1'b1;
`ifdef FORMAL
      wire [11:0] spacing = chan_spacing[rule];
`else
      wire [11:0] spacing = chan_event[rule] ? chan_spacing[rule] : spacing_q;
`endif

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dist_q    <= DIST_MAX;
          spacing_q <= 12'd0;
        end else begin
          dist_q <= chan_event[rule] ? DIST_ONE : (dist_q == DIST_MAX) ? DIST_MAX : dist_q + 1'b1;
          if (chan_event[rule]) spacing_q <= chan_spacing[rule];
        end
      end

      assign chan_met[rule] = ({{(15 - DIST_W) {1'b0}}, gap} >= {4'd0, spacing});
    end
  endgenerate

  // Rules every command obeys, and every command except MRW and MRR
  wire any_met = chan_met[13] && chan_met[14] && chan_met[15] && chan_met[16] && chan_met[17];
  wire common_met = any_met && chan_met[12];

  // ==========================================================================
  // Four-activate window
  // ==========================================================================

  reg  [DIST_W-1:0] push_dist_q    [0:3];
  reg  [      11:0] push_spacing_q [0:3];
  integer entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (entry = 0; entry < 4; entry = entry + 1) begin
        push_dist_q[entry]    <= DIST_MAX;
        push_spacing_q[entry] <= 12'd0;
      end
    end else begin
      for (entry = 0; entry < 4; entry = entry + 1) begin
        if (push_dist_q[entry] != DIST_MAX) push_dist_q[entry] <= push_dist_q[entry] + 1'b1;
      end
      if (is_push) begin
        push_dist_q[0]    <= DIST_ONE;
        push_spacing_q[0] <= t_faw;
        for (entry = 1; entry < 4; entry = entry + 1) begin
          push_dist_q[entry]    <= (push_dist_q[entry-1] == DIST_MAX) ? DIST_MAX :
                                   push_dist_q[entry-1] + 1'b1;
          push_spacing_q[entry] <= push_spacing_q[entry-1];
        end
      end
    end
  end

  // The slot activate, if any, is the most recent one
  wire [DIST_W:0] faw_gap = is_push ? {1'b0, push_dist_q[2]} + 1'b1 :
                                      {1'b0, push_dist_q[3]} + 1'b1;
`ifdef FORMAL
  wire [11:0] faw_spacing = t_faw;
`else
  wire [11:0] faw_spacing = is_push ? push_spacing_q[2] : push_spacing_q[3];
`endif
  wire faw_met = ({{(15 - DIST_W) {1'b0}}, faw_gap} >= {4'd0, faw_spacing});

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

  // ==========================================================================
  // Per-bank rules
  // ==========================================================================

  localparam NUM_BANK_RULES = 26;

  wire [NUM_CHECK-1:0] pre_bank_met;

  genvar index;
  generate
    for (index = 0; index < NUM_CHECK; index = index + 1) begin : g_bank
      localparam [3:0] BANK_INDEX = index;
      wire [3:0] bank = SYMBOLIC ? check_bank : BANK_INDEX;
      wire same = (slot_bank == bank);
      wire in_group = (slot_bank[3:2] == bank[3:2]);
      wire in_pair = (slot_bank[2:0] == bank[2:0]);
      reg [NUM_BANK_RULES-1:0] bank_event;
      reg [11:0] bank_spacing[0:NUM_BANK_RULES-1];
      wire [NUM_BANK_RULES-1:0] met;

      always @(*) begin
        bank_event[0]    = is_act && same;
        bank_spacing[0]  = t_rc;
        bank_event[1]    = is_act && !same;
        bank_spacing[1]  = t_rrd;
        bank_event[2]    = is_pre && same;
        bank_spacing[2]  = t_rppb;
        bank_event[3]    = is_rda && same;
        bank_spacing[3]  = t_rdaact;
        bank_event[4]    = is_wra && same;
        bank_spacing[4]  = t_wraact;
        bank_event[5]    = is_refpb && in_pair;
        bank_spacing[5]  = t_rfcpb;
        bank_event[6]    = is_refpb && !in_pair;
        bank_spacing[6]  = t_pbr2act;
        bank_event[7]    = is_refpb && !in_pair;
        bank_spacing[7]  = t_faw_rrd;
        bank_event[8]    = is_act && same;
        bank_spacing[8]  = t_rcd;
        bank_event[9]    = is_rd && in_group;
        bank_spacing[9]  = cfg_bank16 ? t_ccds : t_ccdl;
        bank_event[10]   = is_rd && !in_group;
        bank_spacing[10] = t_ccds;
        bank_event[11]   = is_wr && in_group;
        bank_spacing[11] = cfg_bank16 ? t_wtrs : t_wtrl;
        bank_event[12]   = is_wr && !in_group;
        bank_spacing[12] = t_wtrs;
        bank_event[13]   = is_wr && in_group;
        bank_spacing[13] = cfg_bank16 ? t_ccds : t_ccdl;
        bank_event[14]   = is_wr && !in_group;
        bank_spacing[14] = t_ccds;
        bank_event[15]   = is_wr && same;
        bank_spacing[15] = t_ccdmw;
        bank_event[16]   = is_act && same;
        bank_spacing[16] = t_ras;
        bank_event[17]   = is_rd && same;
        bank_spacing[17] = t_rtp;
        bank_event[18]   = is_rda && same;
        bank_spacing[18] = t_rdaact;
        bank_event[19]   = is_wr && same;
        bank_spacing[19] = t_wtp;
        bank_event[20]   = is_wra && same;
        bank_spacing[20] = t_wraact;
        bank_event[21]   = is_pre && in_pair;
        bank_spacing[21] = t_rppb;
        bank_event[22]   = is_rda && in_pair;
        bank_spacing[22] = t_rdaact;
        bank_event[23]   = is_wra && in_pair;
        bank_spacing[23] = t_wraact;
        bank_event[24]   = is_refpb && !in_pair;
        bank_spacing[24] = t_faw_rrd;
        bank_event[25]   = is_act && !in_pair;
        bank_spacing[25] = t_faw_rrd;
      end

      for (rule = 0; rule < NUM_BANK_RULES; rule = rule + 1) begin : g_rule
        reg [DIST_W-1:0] dist_q;
        reg [11:0] spacing_q;
        wire [DIST_W:0] gap = bank_event[rule] ? {1'b0, DIST_ONE} : {1'b0, dist_q} + 1'b1;
`ifdef FORMAL
        wire [11:0] spacing = bank_spacing[rule];
`else
        wire [11:0] spacing = bank_event[rule] ? bank_spacing[rule] : spacing_q;
`endif

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            dist_q    <= DIST_MAX;
            spacing_q <= 12'd0;
          end else begin
            dist_q <= bank_event[rule] ? DIST_ONE :
                      (dist_q == DIST_MAX) ? DIST_MAX : dist_q + 1'b1;
            if (bank_event[rule]) spacing_q <= bank_spacing[rule];
          end
        end

        assign met[rule] = ({{(15 - DIST_W) {1'b0}}, gap} >= {4'd0, spacing});
      end

      assign pre_bank_met[index] = &met[20:16];

      `MDC_TIMING_CHECK(a_act, tm_act_ok[bank], common_met && (&met[7:0]) && chan_met[0] && faw_met)
      `MDC_TIMING_CHECK(a_rd, tm_rd_ok[bank], common_met && (&met[12:8]))
      `MDC_TIMING_CHECK(a_wr, tm_wr_ok[bank], common_met && met[8] && met[13] && met[14] && chan_met[1])
      `MDC_TIMING_CHECK(a_mwr, tm_mwr_ok[bank], common_met && met[8] && met[13] && met[14] && met[15] && chan_met[1])
      `MDC_TIMING_CHECK(a_pre, tm_pre_ok[bank], common_met && pre_bank_met[index] && chan_met[2])
      `MDC_TIMING_CHECK(a_refpb, tm_refpb_ok[bank], common_met && (&met[25:21]) && chan_met[0] && chan_met[3] && (!cfg_refpb_faw || faw_met))
    end
  endgenerate

  // ==========================================================================
  // Channel commands
  // ==========================================================================

  `MDC_TIMING_CHECK(a_prea, tm_prea_ok, common_met && (&pre_bank_met) && chan_met[2])
  `MDC_TIMING_CHECK(a_refab, tm_refab_ok, common_met && (&chan_met[7:4]) && chan_met[0])
  `MDC_TIMING_CHECK(a_sre, tm_sre_ok, common_met && chan_met[4] && chan_met[0])
  `MDC_TIMING_CHECK(a_pdx, tm_pdx_ok, common_met && chan_met[8])
  `MDC_TIMING_CHECK(a_srx, tm_srx_ok, common_met && chan_met[9])
  `MDC_TIMING_CHECK(a_zql, tm_zql_ok, common_met && chan_met[10])
  `MDC_TIMING_CHECK(a_mrw, tm_mrw_ok, any_met && chan_met[11])
  `MDC_TIMING_CHECK(a_mrr, tm_mrr_ok, any_met && chan_met[11])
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
