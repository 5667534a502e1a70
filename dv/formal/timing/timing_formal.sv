// ============================================================================
// timing_formal.sv : formal harness for the bank timing engine
// ============================================================================

module timing_formal #(
    parameter  CNT_W    = 3,
    parameter  GROUP    = 0,
    parameter  SWAP     = 1,
    parameter  SWAP_GAP = 0,
    parameter  COVER    = 0,
    localparam SET_BITS = 31 * CNT_W + 12
) (
    input wire                   clk,
    input wire                   slot_valid,
    input wire [4:0]             slot_op,
    input wire [3:0]             slot_bank,
    input wire                   slot_ap,
    input wire                   swap_req,
    input wire [SET_BITS-1:0]    swap_set
);

`include "mdc_defs.vh"
`include "mdc_tset.vh"
`include "mdc_timing.vh"

  localparam NUM_FIELDS = 31;
  localparam NUM_CA = 6;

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
  localparam [2:0] QUIET_LOAD = SWAP_GAP;
  localparam [GAP_W-1:0] GAP_ONE = {{(GAP_W - 1) {1'b0}}, 1'b1};

  // ==========================================================================
  // Reset in the first cycle only
  // ==========================================================================

  wire rst_n;

  formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // ==========================================================================
  // Symbolic sets, swap points and checked bank
  // ==========================================================================

  // Every field is narrowed to CNT_W bits so that no spacing is clamped. The
  // fields hold their free initial value until a swap loads the free value
  // of swap_set, so each set is a symbolic constant between swaps. The set
  // changes in the cycle in which tset_swap is high, as the register block
  // drives them.
  reg  [SET_BITS-1:0] set_q;
  reg                 swap_q;
  reg  [2:0]          quiet_q;
  wire                swap_next = (SWAP != 0) && rst_n && swap_req;

  always @(posedge clk) begin
    if (swap_next) set_q <= swap_set;
  end

  // The slot is empty in the swap cycle, because tFC of at least one cycle
  // follows every swap, and in SWAP_GAP cycles after it. Assertions whose next
  // cycle falls in the gap are off.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_q  <= 1'b0;
      quiet_q <= 3'd0;
    end else begin
      swap_q  <= swap_next;
      quiet_q <= swap_q ? QUIET_LOAD : (quiet_q != 3'd0) ? quiet_q - 3'd1 : 3'd0;
    end
  end

  wire slot_quiet = swap_q || (quiet_q != 3'd0);
  wire check_en = rst_n && !(swap_q && (SWAP_GAP != 0)) && (quiet_q < 3'd2);

  always @(*) begin
    if (!rst_n || slot_quiet) assume (!slot_valid);
  end

  reg cfg_bank16;
  reg cfg_refpb_faw;
  reg [3:0] check_bank;

  always @(posedge clk) begin
    cfg_bank16    <= cfg_bank16;
    cfg_refpb_faw <= cfg_refpb_faw;
    check_bank    <= check_bank;
  end

  wire [CNT_W-1:0] field_rcd = set_q[0*CNT_W+:CNT_W];
  wire [CNT_W-1:0] field_ras = set_q[1*CNT_W+:CNT_W];
  wire [CNT_W-1:0] field_rc = set_q[2*CNT_W+:CNT_W];
  wire [CNT_W-1:0] field_rppb = set_q[3*CNT_W+:CNT_W];
  wire [CNT_W-1:0] field_rpab = set_q[4*CNT_W+:CNT_W];
  wire [CNT_W-1:0] field_rrd = set_q[5*CNT_W+:CNT_W];
  wire [CNT_W-1:0] field_faw = set_q[6*CNT_W+:CNT_W];
  wire [CNT_W-1:0] field_ppd = set_q[7*CNT_W+:CNT_W];
  wire [CNT_W-1:0] field_ccdl = set_q[8*CNT_W+:CNT_W];
  wire [CNT_W-1:0] field_ccds = set_q[9*CNT_W+:CNT_W];
  wire [CNT_W-1:0] field_ccdmw = set_q[10*CNT_W+:CNT_W];
  wire [CNT_W-1:0] field_rtw = set_q[11*CNT_W+:CNT_W];
  wire [CNT_W-1:0] field_wtrl = set_q[12*CNT_W+:CNT_W];
  wire [CNT_W-1:0] field_wtrs = set_q[13*CNT_W+:CNT_W];
  wire [CNT_W-1:0] field_rtp = set_q[14*CNT_W+:CNT_W];
  wire [CNT_W-1:0] field_wtp = set_q[15*CNT_W+:CNT_W];
  wire [CNT_W-1:0] field_rdaact = set_q[16*CNT_W+:CNT_W];
  wire [CNT_W-1:0] field_wraact = set_q[17*CNT_W+:CNT_W];
  wire [CNT_W-1:0] field_mrw = set_q[18*CNT_W+:CNT_W];
  wire [CNT_W-1:0] field_mrd = set_q[19*CNT_W+:CNT_W];
  wire [CNT_W-1:0] field_rfcab = set_q[20*CNT_W+:CNT_W];
  wire [CNT_W-1:0] field_rfcpb = set_q[21*CNT_W+:CNT_W];
  wire [CNT_W-1:0] field_pbr2pbr = set_q[22*CNT_W+:CNT_W];
  wire [CNT_W-1:0] field_pbr2act = set_q[23*CNT_W+:CNT_W];
  wire [CNT_W-1:0] field_xp = set_q[24*CNT_W+:CNT_W];
  wire [CNT_W-1:0] field_cke = set_q[25*CNT_W+:CNT_W];
  wire [CNT_W-1:0] field_sr = set_q[26*CNT_W+:CNT_W];
  wire [CNT_W-1:0] field_xsr = set_q[27*CNT_W+:CNT_W];
  wire [CNT_W-1:0] field_zqlat = set_q[28*CNT_W+:CNT_W];
  wire [CNT_W-1:0] field_zqcal = set_q[29*CNT_W+:CNT_W];
  wire [CNT_W-1:0] field_rwin = set_q[30*CNT_W+:CNT_W];
  wire [1:0]       field_caact = set_q[NUM_FIELDS*CNT_W+0+:2];
  wire [1:0]       field_cacol = set_q[NUM_FIELDS*CNT_W+2+:2];
  wire [1:0]       field_capre = set_q[NUM_FIELDS*CNT_W+4+:2];
  wire [1:0]       field_caref = set_q[NUM_FIELDS*CNT_W+6+:2];
  wire [1:0]       field_camr = set_q[NUM_FIELDS*CNT_W+8+:2];
  wire [1:0]       field_caoth = set_q[NUM_FIELDS*CNT_W+10+:2];

  reg [TSET_W-1:0] tset_active;

  always @(*) begin
    tset_active                         = {TSET_W{1'b0}};
    tset_active[TS_TRCD_LSB+:CNT_W] = field_rcd;
    tset_active[TS_TRAS_LSB+:CNT_W] = field_ras;
    tset_active[TS_TRC_LSB+:CNT_W] = field_rc;
    tset_active[TS_TRPPB_LSB+:CNT_W] = field_rppb;
    tset_active[TS_TRPAB_LSB+:CNT_W] = field_rpab;
    tset_active[TS_TRRD_LSB+:CNT_W] = field_rrd;
    tset_active[TS_TFAW_LSB+:CNT_W] = field_faw;
    tset_active[TS_TPPD_LSB+:CNT_W] = field_ppd;
    tset_active[TS_TCCDL_LSB+:CNT_W] = field_ccdl;
    tset_active[TS_TCCDS_LSB+:CNT_W] = field_ccds;
    tset_active[TS_TCCDMW_LSB+:CNT_W] = field_ccdmw;
    tset_active[TS_TRTW_LSB+:CNT_W] = field_rtw;
    tset_active[TS_TWTRL_LSB+:CNT_W] = field_wtrl;
    tset_active[TS_TWTRS_LSB+:CNT_W] = field_wtrs;
    tset_active[TS_TRTP_LSB+:CNT_W] = field_rtp;
    tset_active[TS_TWTP_LSB+:CNT_W] = field_wtp;
    tset_active[TS_TRDAACT_LSB+:CNT_W] = field_rdaact;
    tset_active[TS_TWRAACT_LSB+:CNT_W] = field_wraact;
    tset_active[TS_TMRW_LSB+:CNT_W] = field_mrw;
    tset_active[TS_TMRD_LSB+:CNT_W] = field_mrd;
    tset_active[TS_TRFCAB_LSB+:CNT_W] = field_rfcab;
    tset_active[TS_TRFCPB_LSB+:CNT_W] = field_rfcpb;
    tset_active[TS_TPBR2PBR_LSB+:CNT_W] = field_pbr2pbr;
    tset_active[TS_TPBR2ACT_LSB+:CNT_W] = field_pbr2act;
    tset_active[TS_TXP_LSB+:CNT_W] = field_xp;
    tset_active[TS_TCKE_LSB+:CNT_W] = field_cke;
    tset_active[TS_TSR_LSB+:CNT_W] = field_sr;
    tset_active[TS_TXSR_LSB+:CNT_W] = field_xsr;
    tset_active[TS_TZQLAT_LSB+:CNT_W] = field_zqlat;
    tset_active[TS_TZQCAL_LSB+:CNT_W] = field_zqcal;
    tset_active[TS_RWIN_LSB+:CNT_W] = field_rwin;
    tset_active[TS_CAACT_LSB+:2] = field_caact;
    tset_active[TS_CACOL_LSB+:2] = field_cacol;
    tset_active[TS_CAPRE_LSB+:2] = field_capre;
    tset_active[TS_CAREF_LSB+:2] = field_caref;
    tset_active[TS_CAMR_LSB+:2] = field_camr;
    tset_active[TS_CAOTH_LSB+:2] = field_caoth;
  end

  // Spacings as compared against a gap
  function [GAP_W-1:0] spacing;
    input [CNT_W-1:0] value;
    begin
      spacing = {1'b0, value};
    end
  endfunction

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

  // One-hot slot classes and bank, as the scheduler registers them
  wire [SC_SLOT_NUM-1:0] slot_cmd;
  wire [15:0]            slot_bank_hot;

  mdc_timing #(
      .CNT_W(CNT_W)
  ) u_timing (
      .clk          (clk),
      .rst_n        (rst_n),
      .tset_active  (tset_active),
      .tset_swap    (swap_q),
      .cfg_bank16   (cfg_bank16),
      .cfg_refpb_faw(cfg_refpb_faw),
      .slot_valid   (slot_valid),
      .slot_op      (slot_op),
      .slot_bank    (slot_bank),
      .slot_ap      (slot_ap),
      .slot_cmd     (slot_cmd),
      .slot_bank_hot(slot_bank_hot),
      .slot_cmd_group({4{slot_cmd}}),
      .slot_bank_hot_group({4{slot_bank_hot}}),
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
  wire is_mrr = slot_valid && (slot_op == MDC_OP_MRR);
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

  assign slot_cmd[SC_ACT]   = is_act;
  assign slot_cmd[SC_RD]    = is_rd;
  assign slot_cmd[SC_WR]    = is_wr;
  assign slot_cmd[SC_PRE]   = is_pre;
  assign slot_cmd[SC_PREA]  = is_prea;
  assign slot_cmd[SC_REFAB] = is_refab;
  assign slot_cmd[SC_REFPB] = is_refpb;
  assign slot_cmd[SC_MR]    = is_mr;
  assign slot_cmd[SC_PDE]   = is_pde;
  assign slot_cmd[SC_PDX]   = is_pdx;
  assign slot_cmd[SC_SRE]   = is_sre;
  assign slot_cmd[SC_SRX]   = is_srx;
  assign slot_cmd[SC_ZQS]   = is_zqs;
  assign slot_cmd[SC_ZQL]   = is_zql;
  assign slot_cmd[SC_RDA]   = is_rda;
  assign slot_cmd[SC_WRA]   = is_wra;
  assign slot_bank_hot      = 16'd1 << slot_bank;

  // Bank relations to the checked bank. A REFPB addresses its bank pair.
  wire same_bank = (slot_bank == check_bank);
  wire same_group = (slot_bank[3:2] == check_bank[3:2]);
  wire same_pair = (slot_bank[2:0] == check_bank[2:0]);

  // ==========================================================================
  // Distances to earlier commands
  // ==========================================================================

  localparam NUM_SINCE = 39;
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
  localparam S_READ = 38;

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
  assign since_event[S_READ]       = is_rd || is_mrr;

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

  // tFAW of the set under which each of the four issued
  reg  [CNT_W-1:0] push0_faw_q;
  reg  [CNT_W-1:0] push1_faw_q;
  reg  [CNT_W-1:0] push2_faw_q;
  reg  [CNT_W-1:0] push3_faw_q;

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

  always @(posedge clk) begin
    if (is_push) begin
      push0_faw_q <= field_faw;
      push1_faw_q <= push0_faw_q;
      push2_faw_q <= push1_faw_q;
      push3_faw_q <= push2_faw_q;
    end
  end

  // A slot ACT is the most recent of the four
  wire [GAP_W-1:0] faw_gap = is_push ? {1'b0, push2_dist_q} + 1'b1 : {1'b0, push3_dist_q} + 1'b1;
  wire [CNT_W-1:0] faw_held = is_push ? push2_faw_q : push3_faw_q;
  wire             faw_met = (faw_gap >= spacing(faw_held));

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
  // Spacings of the set under which each earlier command issued
  // ==========================================================================

  // A rule takes its spacing from the set that was active when the earlier
  // command issued, so each spacing is captured with its command.
`define TIMING_FORMAL_HELD(name, index, value) \
  reg  [CNT_W-1:0] name``_q; \
  wire [CNT_W-1:0] name = since_event[index] ? (value) : name``_q; \
  always @(posedge clk) begin \
    if (since_event[index]) name``_q <= (value); \
  end

  localparam CA_PAD = CNT_W - 2;

  wire [CNT_W-1:0] ccd_near_now = cfg_bank16 ? field_ccds : field_ccdl;
  wire [CNT_W-1:0] wtr_near_now = cfg_bank16 ? field_wtrs : field_wtrl;

  `TIMING_FORMAL_HELD(held_ca_act, S_CA_ACT, {{CA_PAD{1'b0}}, field_caact})
  `TIMING_FORMAL_HELD(held_ca_col, S_CA_COL, {{CA_PAD{1'b0}}, field_cacol})
  `TIMING_FORMAL_HELD(held_ca_pre, S_CA_PRE, {{CA_PAD{1'b0}}, field_capre})
  `TIMING_FORMAL_HELD(held_ca_ref, S_CA_REF, {{CA_PAD{1'b0}}, field_caref})
  `TIMING_FORMAL_HELD(held_ca_mr, S_CA_MR, {{CA_PAD{1'b0}}, field_camr})
  `TIMING_FORMAL_HELD(held_ca_oth, S_CA_OTH, {{CA_PAD{1'b0}}, field_caoth})
  `TIMING_FORMAL_HELD(held_refab_rfcab, S_REFAB, field_rfcab)
  `TIMING_FORMAL_HELD(held_pdx_xp, S_PDX, field_xp)
  `TIMING_FORMAL_HELD(held_srx_xsr, S_SRX, field_xsr)
  `TIMING_FORMAL_HELD(held_zql_zqlat, S_ZQL, field_zqlat)
  `TIMING_FORMAL_HELD(held_mr_mrd, S_MR, field_mrd)
  `TIMING_FORMAL_HELD(held_mr_mrw, S_MR, field_mrw)
  `TIMING_FORMAL_HELD(held_act_same_rc, S_ACT_SAME, field_rc)
  `TIMING_FORMAL_HELD(held_act_same_ras, S_ACT_SAME, field_ras)
  `TIMING_FORMAL_HELD(held_act_same_rcd, S_ACT_SAME, field_rcd)
  `TIMING_FORMAL_HELD(held_act_other_rrd, S_ACT_OTHER, field_rrd)
  `TIMING_FORMAL_HELD(held_act_far_rrd, S_ACT_FAR, field_rrd)
  `TIMING_FORMAL_HELD(held_pre_same_rppb, S_PRE_SAME, field_rppb)
  `TIMING_FORMAL_HELD(held_pre_pair_rppb, S_PRE_PAIR, field_rppb)
  `TIMING_FORMAL_HELD(held_pre_any_rppb, S_PRE_ANY, field_rppb)
  `TIMING_FORMAL_HELD(held_prea_rpab, S_PREA, field_rpab)
  `TIMING_FORMAL_HELD(held_ppd_ppd, S_PPD, field_ppd)
  `TIMING_FORMAL_HELD(held_rd_same_rtp, S_RD_SAME, field_rtp)
  `TIMING_FORMAL_HELD(held_wr_same_wtp, S_WR_SAME, field_wtp)
  `TIMING_FORMAL_HELD(held_wr_same_ccdmw, S_WR_SAME, field_ccdmw)
  `TIMING_FORMAL_HELD(held_rda_same_rdaact, S_RDA_SAME, field_rdaact)
  `TIMING_FORMAL_HELD(held_wra_same_wraact, S_WRA_SAME, field_wraact)
  `TIMING_FORMAL_HELD(held_rda_pair_rdaact, S_RDA_PAIR, field_rdaact)
  `TIMING_FORMAL_HELD(held_wra_pair_wraact, S_WRA_PAIR, field_wraact)
  `TIMING_FORMAL_HELD(held_rda_any_rdaact, S_RDA_ANY, field_rdaact)
  `TIMING_FORMAL_HELD(held_wra_any_wraact, S_WRA_ANY, field_wraact)
  `TIMING_FORMAL_HELD(held_rd_near_ccd, S_RD_NEAR, ccd_near_now)
  `TIMING_FORMAL_HELD(held_rd_far_ccds, S_RD_FAR, field_ccds)
  `TIMING_FORMAL_HELD(held_wr_near_wtr, S_WR_NEAR, wtr_near_now)
  `TIMING_FORMAL_HELD(held_wr_far_wtrs, S_WR_FAR, field_wtrs)
  `TIMING_FORMAL_HELD(held_wr_near_ccd, S_WR_NEAR, ccd_near_now)
  `TIMING_FORMAL_HELD(held_wr_far_ccds, S_WR_FAR, field_ccds)
  `TIMING_FORMAL_HELD(held_rd_any_rtw, S_RD_ANY, field_rtw)
  `TIMING_FORMAL_HELD(held_refpb_pair_rfcpb, S_REFPB_PAIR, field_rfcpb)
  `TIMING_FORMAL_HELD(held_refpb_far_pbr2act, S_REFPB_FAR, field_pbr2act)
  `TIMING_FORMAL_HELD(held_refpb_far_rrd, S_REFPB_FAR, field_rrd)
  `TIMING_FORMAL_HELD(held_refpb_any_pbr2pbr, S_REFPB_ANY, field_pbr2pbr)
  `TIMING_FORMAL_HELD(held_refpb_any_rfcpb, S_REFPB_ANY, field_rfcpb)
  `TIMING_FORMAL_HELD(held_zqs_zqcal, S_ZQS, field_zqcal)
  `TIMING_FORMAL_HELD(held_pde_cke, S_PDE, field_cke)
  `TIMING_FORMAL_HELD(held_sre_sr, S_SRE, field_sr)
  `TIMING_FORMAL_HELD(held_read_rwin, S_READ, field_rwin)

`undef TIMING_FORMAL_HELD

  // A CA occupancy of 0 counts as 1
  function [GAP_W-1:0] ca_held;
    input [CNT_W-1:0] value;
    begin
      ca_held = (value == {CNT_W{1'b0}}) ? GAP_ONE : {1'b0, value};
    end
  endfunction

  // Read spacing RWIN+1, and never below 2 because a burst is two beats
  function [GAP_W-1:0] read_held;
    input [CNT_W-1:0] value;
    begin
      read_held = (value == {CNT_W{1'b0}}) ? (GAP_ONE << 1) : {1'b0, value} + GAP_ONE;
    end
  endfunction

  // ==========================================================================
  // Rules met by a command in the next cycle
  // ==========================================================================

  // Every command
  wire any_met = (gap[S_CA_ACT] >= ca_held(held_ca_act)) &&
                 (gap[S_CA_COL] >= ca_held(held_ca_col)) &&
                 (gap[S_CA_PRE] >= ca_held(held_ca_pre)) &&
                 (gap[S_CA_REF] >= ca_held(held_ca_ref)) &&
                 (gap[S_CA_MR] >= ca_held(held_ca_mr)) &&
                 (gap[S_CA_OTH] >= ca_held(held_ca_oth)) &&
                 (gap[S_REFAB] >= spacing(held_refab_rfcab)) &&
                 (gap[S_PDX] >= spacing(held_pdx_xp)) &&
                 (gap[S_SRX] >= spacing(held_srx_xsr)) &&
                 (gap[S_ZQL] >= spacing(held_zql_zqlat));

  // Every command except MRW and MRR
  wire common_met = any_met && (gap[S_MR] >= spacing(held_mr_mrd));

  // Row commands
  wire act_met = common_met && state_free && faw_met &&
                 (gap[S_ACT_SAME] >= spacing(held_act_same_rc)) &&
                 (gap[S_ACT_OTHER] >= spacing(held_act_other_rrd)) &&
                 (gap[S_PRE_SAME] >= spacing(held_pre_same_rppb)) &&
                 (gap[S_PREA] >= spacing(held_prea_rpab)) &&
                 (gap[S_RDA_SAME] >= spacing(held_rda_same_rdaact)) &&
                 (gap[S_WRA_SAME] >= spacing(held_wra_same_wraact)) &&
                 (gap[S_REFPB_PAIR] >= spacing(held_refpb_pair_rfcpb)) &&
                 (gap[S_REFPB_FAR] >= spacing(held_refpb_far_pbr2act)) &&
                 (!cfg_refpb_faw || (gap[S_REFPB_FAR] >= spacing(held_refpb_far_rrd)));
  wire pre_met = common_met && state_free &&
                 (gap[S_ACT_SAME] >= spacing(held_act_same_ras)) &&
                 (gap[S_RD_SAME] >= spacing(held_rd_same_rtp)) &&
                 (gap[S_WR_SAME] >= spacing(held_wr_same_wtp)) &&
                 (gap[S_RDA_SAME] >= spacing(held_rda_same_rdaact)) &&
                 (gap[S_WRA_SAME] >= spacing(held_wra_same_wraact)) &&
                 (gap[S_PPD] >= spacing(held_ppd_ppd));

  // Column commands
  wire rd_met = common_met && state_free &&
                (gap[S_ACT_SAME] >= spacing(held_act_same_rcd)) &&
                (gap[S_RD_NEAR] >= spacing(held_rd_near_ccd)) &&
                (gap[S_RD_FAR] >= spacing(held_rd_far_ccds)) &&
                (gap[S_WR_NEAR] >= spacing(held_wr_near_wtr)) &&
                (gap[S_WR_FAR] >= spacing(held_wr_far_wtrs)) &&
                (gap[S_READ] >= read_held(held_read_rwin));
  wire wr_met = common_met && state_free &&
                (gap[S_ACT_SAME] >= spacing(held_act_same_rcd)) &&
                (gap[S_WR_NEAR] >= spacing(held_wr_near_ccd)) &&
                (gap[S_WR_FAR] >= spacing(held_wr_far_ccds)) &&
                (gap[S_RD_ANY] >= spacing(held_rd_any_rtw));
  wire mwr_met = wr_met && (gap[S_WR_SAME] >= spacing(held_wr_same_ccdmw));

  // Refresh commands
  wire refpb_met = common_met && state_free &&
                   (gap[S_PRE_PAIR] >= spacing(held_pre_pair_rppb)) &&
                   (gap[S_PREA] >= spacing(held_prea_rpab)) &&
                   (gap[S_RDA_PAIR] >= spacing(held_rda_pair_rdaact)) &&
                   (gap[S_WRA_PAIR] >= spacing(held_wra_pair_wraact)) &&
                   (gap[S_REFPB_ANY] >= spacing(held_refpb_any_pbr2pbr)) &&
                   (!cfg_refpb_faw || (faw_met &&
                                       (gap[S_ACT_FAR] >= spacing(held_act_far_rrd)) &&
                                       (gap[S_REFPB_FAR] >= spacing(held_refpb_far_rrd))));
  wire refab_met = common_met && state_free &&
                   (gap[S_PRE_ANY] >= spacing(held_pre_any_rppb)) &&
                   (gap[S_PREA] >= spacing(held_prea_rpab)) &&
                   (gap[S_RDA_ANY] >= spacing(held_rda_any_rdaact)) &&
                   (gap[S_WRA_ANY] >= spacing(held_wra_any_wraact)) &&
                   (gap[S_REFPB_ANY] >= spacing(held_refpb_any_rfcpb));

  // Mode-register, calibration and power-state commands
  wire mr_met = any_met && state_free && (gap[S_MR] >= spacing(held_mr_mrw));
  wire mrw_met = mr_met && (gap[S_PRE_ANY] >= spacing(held_pre_any_rppb)) &&
                 (gap[S_PREA] >= spacing(held_prea_rpab));
  wire mrr_met = mr_met && (gap[S_READ] >= read_held(held_read_rwin));
  wire pde_met = common_met && state_free;
  wire zqs_met = common_met && state_free;
  wire zql_met = common_met && state_free && (gap[S_ZQS] >= spacing(held_zqs_zqcal));
  wire sre_met = common_met && state_free &&
                 (gap[S_PRE_ANY] >= spacing(held_pre_any_rppb)) &&
                 (gap[S_PREA] >= spacing(held_prea_rpab)) &&
                 (gap[S_RDA_ANY] >= spacing(held_rda_any_rdaact)) &&
                 (gap[S_WRA_ANY] >= spacing(held_wra_any_wraact));
  wire pdx_met = common_met && pd_now && !sr_now && (gap[S_PDE] >= spacing(held_pde_cke));
  wire srx_met = common_met && sr_now && !pd_now && (gap[S_SRE] >= spacing(held_sre_sr));

  // ==========================================================================
  // Properties
  // ==========================================================================

  generate
    if (CHECK_ACT) begin : g_act
      a_act: assert property (@(posedge clk) !check_en || !tm_act_ok[check_bank] || act_met);
    end

    if (CHECK_PRE) begin : g_pre
      a_pre: assert property (@(posedge clk) !check_en || !tm_pre_ok[check_bank] || pre_met);
      a_prea: assert property (@(posedge clk) !check_en || !tm_prea_ok || pre_met);
    end

    if (CHECK_COL) begin : g_col
      a_rd: assert property (@(posedge clk) !check_en || !tm_rd_ok[check_bank] || rd_met);
      a_wr: assert property (@(posedge clk) !check_en || !tm_wr_ok[check_bank] || wr_met);
      a_mwr: assert property (@(posedge clk) !check_en || !tm_mwr_ok[check_bank] || mwr_met);
    end

    if (CHECK_REF) begin : g_ref
      a_refpb: assert property (@(posedge clk) !check_en || !tm_refpb_ok[check_bank] || refpb_met);
      a_refab: assert property (@(posedge clk) !check_en || !tm_refab_ok || refab_met);
    end

    if (CHECK_PWR) begin : g_pwr
      a_mrw: assert property (@(posedge clk) !check_en || !tm_mrw_ok || mrw_met);
      a_mrr: assert property (@(posedge clk) !check_en || !tm_mrr_ok || mrr_met);
      a_pde: assert property (@(posedge clk) !check_en || !tm_pde_ok || pde_met);
      a_pdx: assert property (@(posedge clk) !check_en || !tm_pdx_ok || pdx_met);
      a_srx: assert property (@(posedge clk) !check_en || !tm_srx_ok || srx_met);
      a_zqs: assert property (@(posedge clk) !check_en || !tm_zqs_ok || zqs_met);
      a_zql: assert property (@(posedge clk) !check_en || !tm_zql_ok || zql_met);
    end

    if (CHECK_SRE) begin : g_sre
      a_sre: assert property (@(posedge clk) !check_en || !tm_sre_ok || sre_met);
    end
  endgenerate

  // ==========================================================================
  // Commands in the cycle after a swap
  // ==========================================================================

  // The slot assumption leaves the cycle after a swap free. These points show
  // that an ACT there is reached and that the legality of the cycle after it,
  // which the act task proves, is then judged under the new tRRD, both where
  // the new set holds the next ACT and where it releases it.
  generate
    if (COVER != 0) begin : g_cover
      reg             swap_d_q;
      reg [CNT_W-1:0] rrd_before_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) swap_d_q <= 1'b0;
        else swap_d_q <= swap_q;
      end

      always @(posedge clk) begin
        if (swap_next) rrd_before_q <= field_rrd;
      end

      wire after_swap = rst_n && swap_d_q && !swap_q;
      wire act_after_swap = after_swap && is_act && !same_bank;
      wire rrd_raised = (rrd_before_q <= DIST_ONE) && (field_rrd >= 3);
      wire rrd_lowered = (rrd_before_q >= 3) && (field_rrd <= DIST_ONE);

      c_cmd_after_swap: cover property (@(posedge clk) after_swap && slot_valid);
      c_act_held: cover property (@(posedge clk) act_after_swap && rrd_raised && !tm_act_ok[check_bank]);
      c_act_released: cover property (@(posedge clk) act_after_swap && rrd_lowered && tm_act_ok[check_bank]);
      c_col_after_swap: cover property (@(posedge clk) after_swap && (is_rd || is_wr) &&
                                        (tm_rd_ok[check_bank] || tm_wr_ok[check_bank]));
    end
  endgenerate

endmodule
