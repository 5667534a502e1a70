// ============================================================================
// timing_formal.sv : formal harness for the bank timing engine
// ============================================================================

module timing_formal #(
    parameter CNT_W = 3,
    parameter GROUP = 0
) (
    input wire       clk,
    input wire       slot_valid,
    input wire [4:0] slot_op,
    input wire [3:0] slot_bank,
    input wire       slot_ap
);

`include "mdc_defs.vh"
`include "mdc_tset.vh"

  localparam GROUP_ALL = 0;
  localparam GROUP_ACT = 1;
  localparam GROUP_COL = 2;
  localparam GROUP_REF = 3;
  localparam GROUP_PWR = 4;
  localparam GROUP_PRE = 5;
  localparam GROUP_SRE = 6;
  localparam CHECK_ACT = (GROUP == GROUP_ALL) || (GROUP == GROUP_ACT);
  localparam CHECK_PRE = (GROUP == GROUP_ALL) || (GROUP == GROUP_PRE);
  localparam CHECK_COL = (GROUP == GROUP_ALL) || (GROUP == GROUP_COL);
  localparam CHECK_REF = (GROUP == GROUP_ALL) || (GROUP == GROUP_REF);
  localparam CHECK_PWR = (GROUP == GROUP_ALL) || (GROUP == GROUP_PWR);
  localparam CHECK_SRE = (GROUP == GROUP_ALL) || (GROUP == GROUP_SRE);
  localparam GAP_W = CNT_W + 1;
  localparam [GAP_W-1:0] GAP_ONE = {{(GAP_W - 1) {1'b0}}, 1'b1};

  // ==========================================================================
  // Symbolic set, configuration and checked bank
  // ==========================================================================

  // Every field is narrowed to CNT_W bits so that no spacing is clamped.
  // The registers hold their free initial value, which makes them symbolic
  // constants.
  reg [CNT_W-1:0] field_rcd;
  reg [CNT_W-1:0] field_ras;
  reg [CNT_W-1:0] field_rc;
  reg [CNT_W-1:0] field_rppb;
  reg [CNT_W-1:0] field_rpab;
  reg [CNT_W-1:0] field_rrd;
  reg [CNT_W-1:0] field_faw;
  reg [CNT_W-1:0] field_ppd;
  reg [CNT_W-1:0] field_ccdl;
  reg [CNT_W-1:0] field_ccds;
  reg [CNT_W-1:0] field_ccdmw;
  reg [CNT_W-1:0] field_rtw;
  reg [CNT_W-1:0] field_wtrl;
  reg [CNT_W-1:0] field_wtrs;
  reg [CNT_W-1:0] field_rtp;
  reg [CNT_W-1:0] field_wtp;
  reg [CNT_W-1:0] field_rdaact;
  reg [CNT_W-1:0] field_wraact;
  reg [CNT_W-1:0] field_mrw;
  reg [CNT_W-1:0] field_mrd;
  reg [CNT_W-1:0] field_rfcab;
  reg [CNT_W-1:0] field_rfcpb;
  reg [CNT_W-1:0] field_pbr2pbr;
  reg [CNT_W-1:0] field_pbr2act;
  reg [CNT_W-1:0] field_xp;
  reg [CNT_W-1:0] field_cke;
  reg [CNT_W-1:0] field_sr;
  reg [CNT_W-1:0] field_xsr;
  reg [CNT_W-1:0] field_zqlat;
  reg [CNT_W-1:0] field_zqcal;
  reg [1:0]       field_caact;
  reg [1:0]       field_cacol;
  reg [1:0]       field_capre;
  reg [1:0]       field_caref;
  reg [1:0]       field_camr;
  reg [1:0]       field_caoth;
  reg             cfg_bank16;
  reg             cfg_refpb_faw;
  reg [3:0]       check_bank;

  always @(posedge clk) begin
    field_rcd     <= field_rcd;
    field_ras     <= field_ras;
    field_rc      <= field_rc;
    field_rppb    <= field_rppb;
    field_rpab    <= field_rpab;
    field_rrd     <= field_rrd;
    field_faw     <= field_faw;
    field_ppd     <= field_ppd;
    field_ccdl    <= field_ccdl;
    field_ccds    <= field_ccds;
    field_ccdmw   <= field_ccdmw;
    field_rtw     <= field_rtw;
    field_wtrl    <= field_wtrl;
    field_wtrs    <= field_wtrs;
    field_rtp     <= field_rtp;
    field_wtp     <= field_wtp;
    field_rdaact  <= field_rdaact;
    field_wraact  <= field_wraact;
    field_mrw     <= field_mrw;
    field_mrd     <= field_mrd;
    field_rfcab   <= field_rfcab;
    field_rfcpb   <= field_rfcpb;
    field_pbr2pbr <= field_pbr2pbr;
    field_pbr2act <= field_pbr2act;
    field_xp      <= field_xp;
    field_cke     <= field_cke;
    field_sr      <= field_sr;
    field_xsr     <= field_xsr;
    field_zqlat   <= field_zqlat;
    field_zqcal   <= field_zqcal;
    field_caact   <= field_caact;
    field_cacol   <= field_cacol;
    field_capre   <= field_capre;
    field_caref   <= field_caref;
    field_camr    <= field_camr;
    field_caoth   <= field_caoth;
    cfg_bank16    <= cfg_bank16;
    cfg_refpb_faw <= cfg_refpb_faw;
    check_bank    <= check_bank;
  end

  reg [TSET_W-1:0] tset_active;

  always @(*) begin
    tset_active                         = {TSET_W{1'b0}};
    tset_active[TS_TRCD_LSB+:CNT_W]     = field_rcd;
    tset_active[TS_TRAS_LSB+:CNT_W]     = field_ras;
    tset_active[TS_TRC_LSB+:CNT_W]      = field_rc;
    tset_active[TS_TRPPB_LSB+:CNT_W]    = field_rppb;
    tset_active[TS_TRPAB_LSB+:CNT_W]    = field_rpab;
    tset_active[TS_TRRD_LSB+:CNT_W]     = field_rrd;
    tset_active[TS_TFAW_LSB+:CNT_W]     = field_faw;
    tset_active[TS_TPPD_LSB+:CNT_W]     = field_ppd;
    tset_active[TS_TCCDL_LSB+:CNT_W]    = field_ccdl;
    tset_active[TS_TCCDS_LSB+:CNT_W]    = field_ccds;
    tset_active[TS_TCCDMW_LSB+:CNT_W]   = field_ccdmw;
    tset_active[TS_TRTW_LSB+:CNT_W]     = field_rtw;
    tset_active[TS_TWTRL_LSB+:CNT_W]    = field_wtrl;
    tset_active[TS_TWTRS_LSB+:CNT_W]    = field_wtrs;
    tset_active[TS_TRTP_LSB+:CNT_W]     = field_rtp;
    tset_active[TS_TWTP_LSB+:CNT_W]     = field_wtp;
    tset_active[TS_TRDAACT_LSB+:CNT_W]  = field_rdaact;
    tset_active[TS_TWRAACT_LSB+:CNT_W]  = field_wraact;
    tset_active[TS_TMRW_LSB+:CNT_W]     = field_mrw;
    tset_active[TS_TMRD_LSB+:CNT_W]     = field_mrd;
    tset_active[TS_TRFCAB_LSB+:CNT_W]   = field_rfcab;
    tset_active[TS_TRFCPB_LSB+:CNT_W]   = field_rfcpb;
    tset_active[TS_TPBR2PBR_LSB+:CNT_W] = field_pbr2pbr;
    tset_active[TS_TPBR2ACT_LSB+:CNT_W] = field_pbr2act;
    tset_active[TS_TXP_LSB+:CNT_W]      = field_xp;
    tset_active[TS_TCKE_LSB+:CNT_W]     = field_cke;
    tset_active[TS_TSR_LSB+:CNT_W]      = field_sr;
    tset_active[TS_TXSR_LSB+:CNT_W]     = field_xsr;
    tset_active[TS_TZQLAT_LSB+:CNT_W]   = field_zqlat;
    tset_active[TS_TZQCAL_LSB+:CNT_W]   = field_zqcal;
    tset_active[TS_CAACT_LSB+:2]        = field_caact;
    tset_active[TS_CACOL_LSB+:2]        = field_cacol;
    tset_active[TS_CAPRE_LSB+:2]        = field_capre;
    tset_active[TS_CAREF_LSB+:2]        = field_caref;
    tset_active[TS_CAMR_LSB+:2]         = field_camr;
    tset_active[TS_CAOTH_LSB+:2]        = field_caoth;
  end

  // Spacings as compared against a gap
  function [GAP_W-1:0] spacing;
    input [CNT_W-1:0] value;
    begin
      spacing = {1'b0, value};
    end
  endfunction

  // A CA occupancy of 0 counts as 1
  function [GAP_W-1:0] ca_spacing;
    input [1:0] value;
    begin
      ca_spacing = (value == 2'd0) ? GAP_ONE : {{(GAP_W - 2) {1'b0}}, value};
    end
  endfunction

  // ==========================================================================
  // Reset in the first cycle only
  // ==========================================================================

  // The harness alone starts from an initial value, and its reset also
  // qualifies the properties.
  /* verilator lint_off PROCASSINIT */
  /* verilator lint_off SYNCASYNCNET */
  reg  rst_n_q = 1'b0;
  /* verilator lint_on SYNCASYNCNET */
  /* verilator lint_on PROCASSINIT */
  wire rst_n = rst_n_q;

  always @(posedge clk) begin
    rst_n_q <= 1'b1;
  end

  always @(*) begin
    if (!rst_n) assume (!slot_valid);
  end

  // ==========================================================================
  // Engine
  // ==========================================================================

  wire [15:0] tm_act_ok;
  wire [15:0] tm_rd_ok;
  wire [15:0] tm_wr_ok;
  wire [15:0] tm_mwr_ok;
  wire [15:0] tm_pre_ok;
  wire [15:0] tm_refpb_ok;
  wire        tm_prea_ok;
  wire        tm_refab_ok;
  wire        tm_mrw_ok;
  wire        tm_mrr_ok;
  wire        tm_pde_ok;
  wire        tm_pdx_ok;
  wire        tm_sre_ok;
  wire        tm_srx_ok;
  wire        tm_zqs_ok;
  wire        tm_zql_ok;
  /* verilator lint_off UNUSEDSIGNAL */
  wire        tm_idle;
  /* verilator lint_on UNUSEDSIGNAL */

  mdc_timing #(
      .CNT_W(CNT_W)
  ) u_timing (
      .clk          (clk),
      .rst_n        (rst_n),
      .tset_active  (tset_active),
      .tset_swap    (1'b0),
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
      .tm_idle      (tm_idle)
  );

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
  wire is_oth = is_pde || is_pdx || is_sre || is_srx || is_zqs || is_zql;
  wire is_rda = is_rd && slot_ap;
  wire is_wra = is_wr && slot_ap;
  wire is_push = is_act || (is_refpb && cfg_refpb_faw);

  // Bank relations to the checked bank. A REFPB addresses its bank pair.
  wire same_bank = (slot_bank == check_bank);
  wire same_group = (slot_bank[3:2] == check_bank[3:2]);
  wire same_pair = (slot_bank[2:0] == check_bank[2:0]);

  // ==========================================================================
  // Distances to earlier commands
  // ==========================================================================

  localparam NUM_SINCE = 38;
  localparam S_ACT_SAME = 0;
  localparam S_ACT_OTHER = 1;
  localparam S_ACT_FAR = 2;
  localparam S_PRE_SAME = 3;
  localparam S_PRE_PAIR = 4;
  localparam S_PRE_ANY = 5;
  localparam S_PREA = 6;
  localparam S_PPD = 7;
  localparam S_RD_SAME = 8;
  localparam S_WR_SAME = 9;
  localparam S_RDA_SAME = 10;
  localparam S_WRA_SAME = 11;
  localparam S_RDA_PAIR = 12;
  localparam S_WRA_PAIR = 13;
  localparam S_RDA_ANY = 14;
  localparam S_WRA_ANY = 15;
  localparam S_RD_NEAR = 16;
  localparam S_RD_FAR = 17;
  localparam S_WR_NEAR = 18;
  localparam S_WR_FAR = 19;
  localparam S_RD_ANY = 20;
  localparam S_REFPB_PAIR = 21;
  localparam S_REFPB_FAR = 22;
  localparam S_REFPB_ANY = 23;
  localparam S_REFAB = 24;
  localparam S_PDE = 25;
  localparam S_PDX = 26;
  localparam S_SRE = 27;
  localparam S_SRX = 28;
  localparam S_ZQS = 29;
  localparam S_ZQL = 30;
  localparam S_MR = 31;
  localparam S_CA_ACT = 32;
  localparam S_CA_COL = 33;
  localparam S_CA_PRE = 34;
  localparam S_CA_REF = 35;
  localparam S_CA_MR = 36;
  localparam S_CA_OTH = 37;

  wire [NUM_SINCE-1:0] since_event;
  wire [GAP_W-1:0]     gap         [0:NUM_SINCE-1];

  assign since_event[S_ACT_SAME]   = is_act && same_bank;
  assign since_event[S_ACT_OTHER]  = is_act && !same_bank;
  assign since_event[S_ACT_FAR]    = is_act && !same_pair;
  assign since_event[S_PRE_SAME]   = is_pre && same_bank;
  assign since_event[S_PRE_PAIR]   = is_pre && same_pair;
  assign since_event[S_PRE_ANY]    = is_pre;
  assign since_event[S_PREA]       = is_prea;
  assign since_event[S_PPD]        = is_pre || is_prea;
  assign since_event[S_RD_SAME]    = is_rd && same_bank;
  assign since_event[S_WR_SAME]    = is_wr && same_bank;
  assign since_event[S_RDA_SAME]   = is_rda && same_bank;
  assign since_event[S_WRA_SAME]   = is_wra && same_bank;
  assign since_event[S_RDA_PAIR]   = is_rda && same_pair;
  assign since_event[S_WRA_PAIR]   = is_wra && same_pair;
  assign since_event[S_RDA_ANY]    = is_rda;
  assign since_event[S_WRA_ANY]    = is_wra;
  assign since_event[S_RD_NEAR]    = is_rd && same_group;
  assign since_event[S_RD_FAR]     = is_rd && !same_group;
  assign since_event[S_WR_NEAR]    = is_wr && same_group;
  assign since_event[S_WR_FAR]     = is_wr && !same_group;
  assign since_event[S_RD_ANY]     = is_rd;
  assign since_event[S_REFPB_PAIR] = is_refpb && same_pair;
  assign since_event[S_REFPB_FAR]  = is_refpb && !same_pair;
  assign since_event[S_REFPB_ANY]  = is_refpb;
  assign since_event[S_REFAB]      = is_refab;
  assign since_event[S_PDE]        = is_pde;
  assign since_event[S_PDX]        = is_pdx;
  assign since_event[S_SRE]        = is_sre;
  assign since_event[S_SRX]        = is_srx;
  assign since_event[S_ZQS]        = is_zqs;
  assign since_event[S_ZQL]        = is_zql;
  assign since_event[S_MR]         = is_mr;
  assign since_event[S_CA_ACT]     = is_act;
  assign since_event[S_CA_COL]     = is_rd || is_wr;
  assign since_event[S_CA_PRE]     = is_pre || is_prea;
  assign since_event[S_CA_REF]     = is_refab || is_refpb;
  assign since_event[S_CA_MR]      = is_mr;
  assign since_event[S_CA_OTH]     = is_oth;

  genvar index;
  generate
    for (index = 0; index < NUM_SINCE; index = index + 1) begin : g_since
      timing_formal_since #(
          .CNT_W(CNT_W)
      ) u_since (
          .clk     (clk),
          .rst_n   (rst_n),
          .event_in(since_event[index]),
          .gap     (gap[index])
      );
    end
  endgenerate

  // ==========================================================================
  // Four-activate window
  // ==========================================================================

  // Entry 0 is the most recent ACT, or REFPB when it counts as one
  localparam [CNT_W-1:0] DIST_MAX = {CNT_W{1'b1}};
  localparam [CNT_W-1:0] DIST_ONE = {{(CNT_W - 1) {1'b0}}, 1'b1};

  reg  [CNT_W-1:0] push0_dist_q;
  reg  [CNT_W-1:0] push1_dist_q;
  reg  [CNT_W-1:0] push2_dist_q;
  reg  [CNT_W-1:0] push3_dist_q;
  wire [CNT_W-1:0] push0_next = (push0_dist_q == DIST_MAX) ? DIST_MAX : push0_dist_q + DIST_ONE;
  wire [CNT_W-1:0] push1_next = (push1_dist_q == DIST_MAX) ? DIST_MAX : push1_dist_q + DIST_ONE;
  wire [CNT_W-1:0] push2_next = (push2_dist_q == DIST_MAX) ? DIST_MAX : push2_dist_q + DIST_ONE;
  wire [CNT_W-1:0] push3_next = (push3_dist_q == DIST_MAX) ? DIST_MAX : push3_dist_q + DIST_ONE;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push0_dist_q <= DIST_MAX;
      push1_dist_q <= DIST_MAX;
      push2_dist_q <= DIST_MAX;
      push3_dist_q <= DIST_MAX;
    end else if (is_push) begin
      push0_dist_q <= DIST_ONE;
      push1_dist_q <= push0_next;
      push2_dist_q <= push1_next;
      push3_dist_q <= push2_next;
    end else begin
      push0_dist_q <= push0_next;
      push1_dist_q <= push1_next;
      push2_dist_q <= push2_next;
      push3_dist_q <= push3_next;
    end
  end

  // A slot ACT is the most recent of the four
  wire [GAP_W-1:0] faw_gap = is_push ? {1'b0, push2_dist_q} + 1'b1 : {1'b0, push3_dist_q} + 1'b1;
  wire             faw_met = (faw_gap >= spacing(field_faw));

  // ==========================================================================
  // Power-down and self-refresh state
  // ==========================================================================

  reg  pd_q;
  reg  sr_q;
  wire pd_now = is_pde || (pd_q && !is_pdx);
  wire sr_now = is_sre || (sr_q && !is_srx);
  wire state_free = !pd_now && !sr_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pd_q <= 1'b0;
      sr_q <= 1'b0;
    end else begin
      pd_q <= pd_now;
      sr_q <= sr_now;
    end
  end

  // ==========================================================================
  // Rules met by a command in the next cycle
  // ==========================================================================

  wire [GAP_W-1:0] ccd_near = cfg_bank16 ? spacing(field_ccds) : spacing(field_ccdl);
  wire [GAP_W-1:0] wtr_near = cfg_bank16 ? spacing(field_wtrs) : spacing(field_wtrl);

  // Every command
  wire any_met = (gap[S_CA_ACT] >= ca_spacing(field_caact)) &&
                 (gap[S_CA_COL] >= ca_spacing(field_cacol)) &&
                 (gap[S_CA_PRE] >= ca_spacing(field_capre)) &&
                 (gap[S_CA_REF] >= ca_spacing(field_caref)) &&
                 (gap[S_CA_MR] >= ca_spacing(field_camr)) &&
                 (gap[S_CA_OTH] >= ca_spacing(field_caoth)) &&
                 (gap[S_REFAB] >= spacing(field_rfcab)) &&
                 (gap[S_PDX] >= spacing(field_xp)) &&
                 (gap[S_SRX] >= spacing(field_xsr)) &&
                 (gap[S_ZQL] >= spacing(field_zqlat));

  // Every command except MRW and MRR
  wire common_met = any_met && (gap[S_MR] >= spacing(field_mrd));

  // Row commands
  wire act_met = common_met && state_free && faw_met &&
                 (gap[S_ACT_SAME] >= spacing(field_rc)) &&
                 (gap[S_ACT_OTHER] >= spacing(field_rrd)) &&
                 (gap[S_PRE_SAME] >= spacing(field_rppb)) &&
                 (gap[S_PREA] >= spacing(field_rpab)) &&
                 (gap[S_RDA_SAME] >= spacing(field_rdaact)) &&
                 (gap[S_WRA_SAME] >= spacing(field_wraact)) &&
                 (gap[S_REFPB_PAIR] >= spacing(field_rfcpb)) &&
                 (gap[S_REFPB_FAR] >= spacing(field_pbr2act)) &&
                 (!cfg_refpb_faw || (gap[S_REFPB_FAR] >= spacing(field_rrd)));
  wire pre_met = common_met && state_free &&
                 (gap[S_ACT_SAME] >= spacing(field_ras)) &&
                 (gap[S_RD_SAME] >= spacing(field_rtp)) &&
                 (gap[S_WR_SAME] >= spacing(field_wtp)) &&
                 (gap[S_RDA_SAME] >= spacing(field_rdaact)) &&
                 (gap[S_WRA_SAME] >= spacing(field_wraact)) &&
                 (gap[S_PPD] >= spacing(field_ppd));

  // Column commands
  wire rd_met = common_met && state_free &&
                (gap[S_ACT_SAME] >= spacing(field_rcd)) &&
                (gap[S_RD_NEAR] >= ccd_near) &&
                (gap[S_RD_FAR] >= spacing(field_ccds)) &&
                (gap[S_WR_NEAR] >= wtr_near) &&
                (gap[S_WR_FAR] >= spacing(field_wtrs));
  wire wr_met = common_met && state_free &&
                (gap[S_ACT_SAME] >= spacing(field_rcd)) &&
                (gap[S_WR_NEAR] >= ccd_near) &&
                (gap[S_WR_FAR] >= spacing(field_ccds)) &&
                (gap[S_RD_ANY] >= spacing(field_rtw));
  wire mwr_met = wr_met && (gap[S_WR_SAME] >= spacing(field_ccdmw));

  // Refresh commands
  wire refpb_met = common_met && state_free &&
                   (gap[S_PRE_PAIR] >= spacing(field_rppb)) &&
                   (gap[S_PREA] >= spacing(field_rpab)) &&
                   (gap[S_RDA_PAIR] >= spacing(field_rdaact)) &&
                   (gap[S_WRA_PAIR] >= spacing(field_wraact)) &&
                   (gap[S_REFPB_ANY] >= spacing(field_pbr2pbr)) &&
                   (!cfg_refpb_faw || (faw_met &&
                                       (gap[S_ACT_FAR] >= spacing(field_rrd)) &&
                                       (gap[S_REFPB_FAR] >= spacing(field_rrd))));
  wire refab_met = common_met && state_free &&
                   (gap[S_PRE_ANY] >= spacing(field_rppb)) &&
                   (gap[S_PREA] >= spacing(field_rpab)) &&
                   (gap[S_RDA_ANY] >= spacing(field_rdaact)) &&
                   (gap[S_WRA_ANY] >= spacing(field_wraact)) &&
                   (gap[S_REFPB_ANY] >= spacing(field_rfcpb));

  // Mode-register, calibration and power-state commands
  wire mr_met = any_met && state_free && (gap[S_MR] >= spacing(field_mrw));
  wire pde_met = common_met && state_free;
  wire zqs_met = common_met && state_free;
  wire zql_met = common_met && state_free && (gap[S_ZQS] >= spacing(field_zqcal));
  wire sre_met = common_met && state_free &&
                 (gap[S_PRE_ANY] >= spacing(field_rppb)) &&
                 (gap[S_PREA] >= spacing(field_rpab)) &&
                 (gap[S_RDA_ANY] >= spacing(field_rdaact)) &&
                 (gap[S_WRA_ANY] >= spacing(field_wraact));
  wire pdx_met = common_met && pd_now && !sr_now && (gap[S_PDE] >= spacing(field_cke));
  wire srx_met = common_met && sr_now && !pd_now && (gap[S_SRE] >= spacing(field_sr));

  // ==========================================================================
  // Properties
  // ==========================================================================

  generate
    if (CHECK_ACT) begin : g_act
      a_act: assert property (@(posedge clk) !rst_n || !tm_act_ok[check_bank] || act_met);
    end

    if (CHECK_PRE) begin : g_pre
      a_pre: assert property (@(posedge clk) !rst_n || !tm_pre_ok[check_bank] || pre_met);
      a_prea: assert property (@(posedge clk) !rst_n || !tm_prea_ok || pre_met);
    end

    if (CHECK_COL) begin : g_col
      a_rd: assert property (@(posedge clk) !rst_n || !tm_rd_ok[check_bank] || rd_met);
      a_wr: assert property (@(posedge clk) !rst_n || !tm_wr_ok[check_bank] || wr_met);
      a_mwr: assert property (@(posedge clk) !rst_n || !tm_mwr_ok[check_bank] || mwr_met);
    end

    if (CHECK_REF) begin : g_ref
      a_refpb: assert property (@(posedge clk) !rst_n || !tm_refpb_ok[check_bank] || refpb_met);
      a_refab: assert property (@(posedge clk) !rst_n || !tm_refab_ok || refab_met);
    end

    if (CHECK_PWR) begin : g_pwr
      a_mrw: assert property (@(posedge clk) !rst_n || !tm_mrw_ok || mr_met);
      a_mrr: assert property (@(posedge clk) !rst_n || !tm_mrr_ok || mr_met);
      a_pde: assert property (@(posedge clk) !rst_n || !tm_pde_ok || pde_met);
      a_pdx: assert property (@(posedge clk) !rst_n || !tm_pdx_ok || pdx_met);
      a_srx: assert property (@(posedge clk) !rst_n || !tm_srx_ok || srx_met);
      a_zqs: assert property (@(posedge clk) !rst_n || !tm_zqs_ok || zqs_met);
      a_zql: assert property (@(posedge clk) !rst_n || !tm_zql_ok || zql_met);
    end

    if (CHECK_SRE) begin : g_sre
      a_sre: assert property (@(posedge clk) !rst_n || !tm_sre_ok || sre_met);
    end
  endgenerate

endmodule
