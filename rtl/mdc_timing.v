// ============================================================================
// mdc_timing.v : bank timing engine
// ============================================================================

module mdc_timing #(
    parameter CNT_W = 12,
    parameter SET_W = 512
) (
    input  wire              clk,
    input  wire              rst_n,

    // Timing set and configuration
    // The data-path, refresh-interval and mode-register words belong to other
    // units. The derived set follows tset_active every cycle, so the swap
    // pulse is only checked in the bound checker.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [SET_W-1:0]  tset_active,
    input  wire              tset_swap,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire              cfg_bank16,
    input  wire              cfg_refpb_faw,

    // Slot broadcast
    input  wire              slot_valid,
    input  wire [4:0]        slot_op,
    input  wire [3:0]        slot_bank,
    input  wire              slot_ap,

    // Legality for the next cycle
    output wire [15:0]       tm_act_ok,
    output wire [15:0]       tm_rd_ok,
    output wire [15:0]       tm_wr_ok,
    output wire [15:0]       tm_mwr_ok,
    output wire [15:0]       tm_pre_ok,
    output wire [15:0]       tm_refpb_ok,
    output wire              tm_prea_ok,
    output wire              tm_refab_ok,
    output wire              tm_mrw_ok,
    output wire              tm_mrr_ok,
    output wire              tm_pde_ok,
    output wire              tm_pdx_ok,
    output wire              tm_sre_ok,
    output wire              tm_srx_ok,
    output wire              tm_zqs_ok,
    output wire              tm_zql_ok,
    output wire              tm_idle
);

`include "mdc_defs.vh"
`include "mdc_tset.vh"

  localparam NUM_PAIRS = MDC_NUM_BANKS / 2;
  localparam PAIR_W = MDC_BANK_W - 1;
  localparam [31:0] CNT_MAX = (32'd1 << CNT_W) - 32'd1;
  localparam [CNT_W-1:0] CNT_ZERO = {CNT_W{1'b0}};
  localparam [CNT_W-1:0] CNT_ONE = {{(CNT_W - 1) {1'b0}}, 1'b1};

  // ==========================================================================
  // Field helpers
  // ==========================================================================

  // Spacing minus one, clamped to the counter range
  function [CNT_W-1:0] spacing_m1;
    input [11:0] spacing;
    reg [31:0] value;
    begin
      value = (spacing == 12'd0) ? 32'd0 : {20'd0, spacing} - 32'd1;
      if (value > CNT_MAX) value = CNT_MAX;
      spacing_m1 = value[CNT_W-1:0];
    end
  endfunction

  function [CNT_W-1:0] max_value;
    input [CNT_W-1:0] a;
    input [CNT_W-1:0] b;
    begin
      max_value = (a > b) ? a : b;
    end
  endfunction

  // ==========================================================================
  // Derived set stage
  // ==========================================================================

  // The set is re-derived every cycle. A swap is followed by at least four
  // empty slot cycles, so the one-cycle lag never meets a command.
  wire [11:0] ts_trcd = {4'd0, tset_active[TS_TRCD_LSB+:TS_TRCD_W]};
  wire [11:0] ts_tras = {4'd0, tset_active[TS_TRAS_LSB+:TS_TRAS_W]};
  wire [11:0] ts_trc = {4'd0, tset_active[TS_TRC_LSB+:TS_TRC_W]};
  wire [11:0] ts_trppb = {4'd0, tset_active[TS_TRPPB_LSB+:TS_TRPPB_W]};
  wire [11:0] ts_trpab = {4'd0, tset_active[TS_TRPAB_LSB+:TS_TRPAB_W]};
  wire [11:0] ts_trrd = {4'd0, tset_active[TS_TRRD_LSB+:TS_TRRD_W]};
  wire [11:0] ts_tfaw = {4'd0, tset_active[TS_TFAW_LSB+:TS_TFAW_W]};
  wire [11:0] ts_tppd = {4'd0, tset_active[TS_TPPD_LSB+:TS_TPPD_W]};
  wire [11:0] ts_tccdl = {4'd0, tset_active[TS_TCCDL_LSB+:TS_TCCDL_W]};
  wire [11:0] ts_tccds = {4'd0, tset_active[TS_TCCDS_LSB+:TS_TCCDS_W]};
  wire [11:0] ts_tccdmw = {4'd0, tset_active[TS_TCCDMW_LSB+:TS_TCCDMW_W]};
  wire [11:0] ts_trtw = {4'd0, tset_active[TS_TRTW_LSB+:TS_TRTW_W]};
  wire [11:0] ts_twtrl = {4'd0, tset_active[TS_TWTRL_LSB+:TS_TWTRL_W]};
  wire [11:0] ts_twtrs = {4'd0, tset_active[TS_TWTRS_LSB+:TS_TWTRS_W]};
  wire [11:0] ts_trtp = {4'd0, tset_active[TS_TRTP_LSB+:TS_TRTP_W]};
  wire [11:0] ts_twtp = {4'd0, tset_active[TS_TWTP_LSB+:TS_TWTP_W]};
  wire [11:0] ts_trdaact = {4'd0, tset_active[TS_TRDAACT_LSB+:TS_TRDAACT_W]};
  wire [11:0] ts_twraact = {4'd0, tset_active[TS_TWRAACT_LSB+:TS_TWRAACT_W]};
  wire [11:0] ts_tmrw = {4'd0, tset_active[TS_TMRW_LSB+:TS_TMRW_W]};
  wire [11:0] ts_tmrd = {4'd0, tset_active[TS_TMRD_LSB+:TS_TMRD_W]};
  wire [11:0] ts_trfcab = tset_active[TS_TRFCAB_LSB+:TS_TRFCAB_W];
  wire [11:0] ts_trfcpb = tset_active[TS_TRFCPB_LSB+:TS_TRFCPB_W];
  wire [11:0] ts_tpbr2pbr = {4'd0, tset_active[TS_TPBR2PBR_LSB+:TS_TPBR2PBR_W]};
  wire [11:0] ts_tpbr2act = {4'd0, tset_active[TS_TPBR2ACT_LSB+:TS_TPBR2ACT_W]};
  wire [11:0] ts_txp = {4'd0, tset_active[TS_TXP_LSB+:TS_TXP_W]};
  wire [11:0] ts_tcke = {4'd0, tset_active[TS_TCKE_LSB+:TS_TCKE_W]};
  wire [11:0] ts_tsr = {4'd0, tset_active[TS_TSR_LSB+:TS_TSR_W]};
  wire [11:0] ts_txsr = tset_active[TS_TXSR_LSB+:TS_TXSR_W];
  wire [11:0] ts_tzqlat = {4'd0, tset_active[TS_TZQLAT_LSB+:TS_TZQLAT_W]};
  wire [11:0] ts_tzqcal = tset_active[TS_TZQCAL_LSB+:TS_TZQCAL_W];
  wire [11:0] ts_caact = {10'd0, tset_active[TS_CAACT_LSB+:TS_CAACT_W]};
  wire [11:0] ts_cacol = {10'd0, tset_active[TS_CACOL_LSB+:TS_CACOL_W]};
  wire [11:0] ts_capre = {10'd0, tset_active[TS_CAPRE_LSB+:TS_CAPRE_W]};
  wire [11:0] ts_caref = {10'd0, tset_active[TS_CAREF_LSB+:TS_CAREF_W]};
  wire [11:0] ts_camr = {10'd0, tset_active[TS_CAMR_LSB+:TS_CAMR_W]};
  wire [11:0] ts_caoth = {10'd0, tset_active[TS_CAOTH_LSB+:TS_CAOTH_W]};

  // Load values, spacing minus one
  reg [CNT_W-1:0] tm_trcd_q;
  reg [CNT_W-1:0] tm_tras_q;
  reg [CNT_W-1:0] tm_trc_q;
  reg [CNT_W-1:0] tm_trppb_q;
  reg [CNT_W-1:0] tm_trpab_q;
  reg [CNT_W-1:0] tm_trrd_q;
  reg [CNT_W-1:0] tm_tfaw_q;
  reg [CNT_W-1:0] tm_tppd_q;
  reg [CNT_W-1:0] tm_tccdl_q;
  reg [CNT_W-1:0] tm_tccds_q;
  reg [CNT_W-1:0] tm_tccdmw_q;
  reg [CNT_W-1:0] tm_trtw_q;
  reg [CNT_W-1:0] tm_twtrl_q;
  reg [CNT_W-1:0] tm_twtrs_q;
  reg [CNT_W-1:0] tm_trtp_q;
  reg [CNT_W-1:0] tm_twtp_q;
  reg [CNT_W-1:0] tm_rda_pre_q;
  reg [CNT_W-1:0] tm_wra_pre_q;
  reg [CNT_W-1:0] tm_trdaact_q;
  reg [CNT_W-1:0] tm_twraact_q;
  reg [CNT_W-1:0] tm_tmrw_q;
  reg [CNT_W-1:0] tm_tmrd_q;
  reg [CNT_W-1:0] tm_trfcpb_q;
  reg [CNT_W-1:0] tm_tpbr2pbr_q;
  reg [CNT_W-1:0] tm_far_act_q;
  reg [CNT_W-1:0] tm_far_refpb_q;
  reg [CNT_W-1:0] tm_tcke_q;
  reg [CNT_W-1:0] tm_tsr_q;
  reg [CNT_W-1:0] tm_tzqcal_q;
  reg [CNT_W-1:0] tm_caact_q;
  reg [CNT_W-1:0] tm_cacol_q;
  reg [CNT_W-1:0] tm_capre_q;
  reg [CNT_W-1:0] tm_caref_q;
  reg [CNT_W-1:0] tm_camr_q;
  reg [CNT_W-1:0] tm_caoth_q;
  reg [CNT_W-1:0] tm_refab_all_q;
  reg [CNT_W-1:0] tm_pdx_all_q;
  reg [CNT_W-1:0] tm_srx_all_q;
  reg [CNT_W-1:0] tm_zql_all_q;

  // Pairwise table, set when a spacing is met one cycle later
  reg             tm_pair_trcd_q;
  reg             tm_pair_tras_q;
  reg             tm_pair_trc_q;
  reg             tm_pair_trppb_q;
  reg             tm_pair_trpab_q;
  reg             tm_pair_trrd_q;
  reg             tm_pair_tppd_q;
  reg             tm_pair_tccdl_q;
  reg             tm_pair_tccds_q;
  reg             tm_pair_tccdmw_q;
  reg             tm_pair_trtw_q;
  reg             tm_pair_twtrl_q;
  reg             tm_pair_twtrs_q;
  reg             tm_pair_trtp_q;
  reg             tm_pair_twtp_q;
  reg             tm_pair_trdaact_q;
  reg             tm_pair_twraact_q;
  reg             tm_pair_tmrw_q;
  reg             tm_pair_tmrd_q;
  reg             tm_pair_trfcpb_q;
  reg             tm_pair_tpbr2pbr_q;
  reg             tm_pair_far_act_q;
  reg             tm_pair_tcke_q;
  reg             tm_pair_tsr_q;
  reg             tm_pair_tzqcal_q;
  reg             tm_pair_act_q;
  reg             tm_pair_col_q;
  reg             tm_pair_pre_q;
  reg             tm_pair_refab_q;
  reg             tm_pair_ref_q;
  reg             tm_pair_mr_q;
  reg             tm_pair_oth_q;
  reg             tm_pair_pdx_q;
  reg             tm_pair_srx_q;
  reg             tm_pair_zql_q;
  reg             tm_bank16_q;
  reg             tm_refpb_faw_q;

  wire [CNT_W-1:0] trrd_m1 = spacing_m1(ts_trrd);
  wire [CNT_W-1:0] faw_trrd_m1 = cfg_refpb_faw ? trrd_m1 : CNT_ZERO;
  wire [CNT_W-1:0] caoth_m1 = spacing_m1(ts_caoth);

  // Next derived values
  wire [CNT_W-1:0] trcd_d                = spacing_m1(ts_trcd);
  wire [CNT_W-1:0] tras_d                = spacing_m1(ts_tras);
  wire [CNT_W-1:0] trc_d                 = spacing_m1(ts_trc);
  wire [CNT_W-1:0] trppb_d               = spacing_m1(ts_trppb);
  wire [CNT_W-1:0] trpab_d               = spacing_m1(ts_trpab);
  wire [CNT_W-1:0] tfaw_d                = spacing_m1(ts_tfaw);
  wire [CNT_W-1:0] tppd_d                = spacing_m1(ts_tppd);
  wire [CNT_W-1:0] tccdl_d               = spacing_m1(ts_tccdl);
  wire [CNT_W-1:0] tccds_d               = spacing_m1(ts_tccds);
  wire [CNT_W-1:0] tccdmw_d              = spacing_m1(ts_tccdmw);
  wire [CNT_W-1:0] trtw_d                = spacing_m1(ts_trtw);
  wire [CNT_W-1:0] twtrl_d               = spacing_m1(ts_twtrl);
  wire [CNT_W-1:0] twtrs_d               = spacing_m1(ts_twtrs);
  wire [CNT_W-1:0] trtp_d                = spacing_m1(ts_trtp);
  wire [CNT_W-1:0] twtp_d                = spacing_m1(ts_twtp);
  wire [CNT_W-1:0] rda_pre_d             = max_value(spacing_m1(ts_trtp), spacing_m1(ts_trdaact));
  wire [CNT_W-1:0] wra_pre_d             = max_value(spacing_m1(ts_twtp), spacing_m1(ts_twraact));
  wire [CNT_W-1:0] trdaact_d             = spacing_m1(ts_trdaact);
  wire [CNT_W-1:0] twraact_d             = spacing_m1(ts_twraact);
  wire [CNT_W-1:0] tmrw_d                = spacing_m1(ts_tmrw);
  wire [CNT_W-1:0] tmrd_d                = spacing_m1(ts_tmrd);
  wire [CNT_W-1:0] trfcpb_d              = spacing_m1(ts_trfcpb);
  wire [CNT_W-1:0] tpbr2pbr_d            = spacing_m1(ts_tpbr2pbr);
  wire [CNT_W-1:0] far_act_d             = max_value(spacing_m1(ts_tpbr2act), faw_trrd_m1);
  wire [CNT_W-1:0] far_refpb_d           = max_value(spacing_m1(ts_tpbr2pbr), faw_trrd_m1);
  wire [CNT_W-1:0] tcke_d                = spacing_m1(ts_tcke);
  wire [CNT_W-1:0] tsr_d                 = spacing_m1(ts_tsr);
  wire [CNT_W-1:0] tzqcal_d              = spacing_m1(ts_tzqcal);
  wire [CNT_W-1:0] caact_d               = spacing_m1(ts_caact);
  wire [CNT_W-1:0] cacol_d               = spacing_m1(ts_cacol);
  wire [CNT_W-1:0] capre_d               = spacing_m1(ts_capre);
  wire [CNT_W-1:0] caref_d               = spacing_m1(ts_caref);
  wire [CNT_W-1:0] camr_d                = spacing_m1(ts_camr);
  wire [CNT_W-1:0] refab_all_d           = max_value(spacing_m1(ts_caref), spacing_m1(ts_trfcab));
  wire [CNT_W-1:0] pdx_all_d             = max_value(caoth_m1, spacing_m1(ts_txp));
  wire [CNT_W-1:0] srx_all_d             = max_value(caoth_m1, spacing_m1(ts_txsr));
  wire [CNT_W-1:0] zql_all_d             = max_value(caoth_m1, spacing_m1(ts_tzqlat));

  // The derived stage has no reset. It reloads on every clock, reset
  // included, so it holds the active set from the first cycle after reset.
  always @(posedge clk) begin
    tm_trcd_q          <= trcd_d;
    tm_tras_q          <= tras_d;
    tm_trc_q           <= trc_d;
    tm_trppb_q         <= trppb_d;
    tm_trpab_q         <= trpab_d;
    tm_trrd_q          <= trrd_m1;
    tm_tfaw_q          <= tfaw_d;
    tm_tppd_q          <= tppd_d;
    tm_tccdl_q         <= tccdl_d;
    tm_tccds_q         <= tccds_d;
    tm_tccdmw_q        <= tccdmw_d;
    tm_trtw_q          <= trtw_d;
    tm_twtrl_q         <= twtrl_d;
    tm_twtrs_q         <= twtrs_d;
    tm_trtp_q          <= trtp_d;
    tm_twtp_q          <= twtp_d;
    tm_rda_pre_q       <= rda_pre_d;
    tm_wra_pre_q       <= wra_pre_d;
    tm_trdaact_q       <= trdaact_d;
    tm_twraact_q       <= twraact_d;
    tm_tmrw_q          <= tmrw_d;
    tm_tmrd_q          <= tmrd_d;
    tm_trfcpb_q        <= trfcpb_d;
    tm_tpbr2pbr_q      <= tpbr2pbr_d;
    tm_far_act_q       <= far_act_d;
    tm_far_refpb_q     <= far_refpb_d;
    tm_tcke_q          <= tcke_d;
    tm_tsr_q           <= tsr_d;
    tm_tzqcal_q        <= tzqcal_d;
    tm_caact_q         <= caact_d;
    tm_cacol_q         <= cacol_d;
    tm_capre_q         <= capre_d;
    tm_caref_q         <= caref_d;
    tm_camr_q          <= camr_d;
    tm_caoth_q         <= caoth_m1;
    tm_refab_all_q     <= refab_all_d;
    tm_pdx_all_q       <= pdx_all_d;
    tm_srx_all_q       <= srx_all_d;
    tm_zql_all_q       <= zql_all_d;
    tm_pair_trcd_q     <= (ts_trcd <= 12'd1);
    tm_pair_tras_q     <= (ts_tras <= 12'd1);
    tm_pair_trc_q      <= (ts_trc <= 12'd1);
    tm_pair_trppb_q    <= (ts_trppb <= 12'd1);
    tm_pair_trpab_q    <= (ts_trpab <= 12'd1);
    tm_pair_trrd_q     <= (ts_trrd <= 12'd1);
    tm_pair_tppd_q     <= (ts_tppd <= 12'd1);
    tm_pair_tccdl_q    <= (ts_tccdl <= 12'd1);
    tm_pair_tccds_q    <= (ts_tccds <= 12'd1);
    tm_pair_tccdmw_q   <= (ts_tccdmw <= 12'd1);
    tm_pair_trtw_q     <= (ts_trtw <= 12'd1);
    tm_pair_twtrl_q    <= (ts_twtrl <= 12'd1);
    tm_pair_twtrs_q    <= (ts_twtrs <= 12'd1);
    tm_pair_trtp_q     <= (ts_trtp <= 12'd1);
    tm_pair_twtp_q     <= (ts_twtp <= 12'd1);
    tm_pair_trdaact_q  <= (ts_trdaact <= 12'd1);
    tm_pair_twraact_q  <= (ts_twraact <= 12'd1);
    tm_pair_tmrw_q     <= (ts_tmrw <= 12'd1);
    tm_pair_tmrd_q     <= (ts_tmrd <= 12'd1);
    tm_pair_trfcpb_q   <= (ts_trfcpb <= 12'd1);
    tm_pair_tpbr2pbr_q <= (ts_tpbr2pbr <= 12'd1);
    tm_pair_far_act_q  <= (ts_tpbr2act <= 12'd1) && (!cfg_refpb_faw || (ts_trrd <= 12'd1));
    tm_pair_tcke_q     <= (ts_tcke <= 12'd1);
    tm_pair_tsr_q      <= (ts_tsr <= 12'd1);
    tm_pair_tzqcal_q   <= (ts_tzqcal <= 12'd1);
    tm_pair_act_q      <= (ts_caact <= 12'd1);
    tm_pair_col_q      <= (ts_cacol <= 12'd1);
    tm_pair_pre_q      <= (ts_capre <= 12'd1);
    tm_pair_refab_q    <= (ts_caref <= 12'd1) && (ts_trfcab <= 12'd1);
    tm_pair_ref_q      <= (ts_caref <= 12'd1);
    tm_pair_mr_q       <= (ts_camr <= 12'd1);
    tm_pair_oth_q      <= (ts_caoth <= 12'd1);
    tm_pair_pdx_q      <= (ts_caoth <= 12'd1) && (ts_txp <= 12'd1);
    tm_pair_srx_q      <= (ts_caoth <= 12'd1) && (ts_txsr <= 12'd1);
    tm_pair_zql_q      <= (ts_caoth <= 12'd1) && (ts_tzqlat <= 12'd1);
    tm_bank16_q        <= cfg_bank16;
    tm_refpb_faw_q     <= cfg_refpb_faw;
  end

  // ==========================================================================
  // Slot decode
  // ==========================================================================

  wire slot_act = slot_valid && (slot_op == MDC_OP_ACT);
  wire slot_rd = slot_valid && (slot_op == MDC_OP_RD);
  wire slot_wr = slot_valid && ((slot_op == MDC_OP_WR) || (slot_op == MDC_OP_MWR));
  wire slot_pre = slot_valid && (slot_op == MDC_OP_PRE);
  wire slot_prea = slot_valid && (slot_op == MDC_OP_PREA);
  wire slot_refab = slot_valid && (slot_op == MDC_OP_REFAB);
  wire slot_refpb = slot_valid && (slot_op == MDC_OP_REFPB);
  wire slot_mr = slot_valid && ((slot_op == MDC_OP_MRW) || (slot_op == MDC_OP_MRR));
  wire slot_pde = slot_valid && (slot_op == MDC_OP_PDE);
  wire slot_pdx = slot_valid && (slot_op == MDC_OP_PDX);
  wire slot_sre = slot_valid && (slot_op == MDC_OP_SRE);
  wire slot_srx = slot_valid && (slot_op == MDC_OP_SRX);
  wire slot_zqs = slot_valid && (slot_op == MDC_OP_ZQS);
  wire slot_zql = slot_valid && (slot_op == MDC_OP_ZQL);
  wire slot_rda = slot_rd && slot_ap;
  wire slot_wra = slot_wr && slot_ap;
  wire slot_push = slot_act || (slot_refpb && tm_refpb_faw_q);
  wire [MDC_BG_W-1:0] slot_group = slot_bank[MDC_BANK_W-1:MDC_BANK_W-MDC_BG_W];
  wire [PAIR_W-1:0] slot_pair = slot_bank[PAIR_W-1:0];

  // ==========================================================================
  // Power-down and self-refresh state
  // ==========================================================================

  reg  tm_pd_q;
  reg  tm_sr_q;
  wire pd_now = slot_pde || (tm_pd_q && !slot_pdx);
  wire sr_now = slot_sre || (tm_sr_q && !slot_srx);
  wire state_free = !pd_now && !sr_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tm_pd_q <= 1'b0;
      tm_sr_q <= 1'b0;
    end else begin
      tm_pd_q <= pd_now;
      tm_sr_q <= sr_now;
    end
  end

  // ==========================================================================
  // Channel counters
  // ==========================================================================

  reg  [CNT_W-1:0] all_load;
  wire [CNT_W-1:0] nonmr_load = slot_mr ? tm_tmrd_q : CNT_ZERO;
  wire [CNT_W-1:0] mr_load = slot_mr ? tm_tmrw_q : CNT_ZERO;
  reg  [CNT_W-1:0] refab_load;
  reg  [CNT_W-1:0] sre_load;
  wire [CNT_W-1:0] pdx_load = slot_pde ? tm_tcke_q : CNT_ZERO;
  wire [CNT_W-1:0] srx_load = slot_sre ? tm_tsr_q : CNT_ZERO;
  wire [CNT_W-1:0] zql_load = slot_zqs ? tm_tzqcal_q : CNT_ZERO;

  // Command bus occupancy and any-command spacings
  always @(*) begin
    all_load = CNT_ZERO;
    if (slot_act) all_load = tm_caact_q;
    if (slot_rd || slot_wr) all_load = tm_cacol_q;
    if (slot_pre || slot_prea) all_load = tm_capre_q;
    if (slot_refab) all_load = tm_refab_all_q;
    if (slot_refpb) all_load = tm_caref_q;
    if (slot_mr) all_load = tm_camr_q;
    if (slot_pde || slot_sre || slot_zqs) all_load = tm_caoth_q;
    if (slot_pdx) all_load = tm_pdx_all_q;
    if (slot_srx) all_load = tm_srx_all_q;
    if (slot_zql) all_load = tm_zql_all_q;
  end

  always @(*) begin
    refab_load = CNT_ZERO;
    if (slot_pre) refab_load = tm_trppb_q;
    if (slot_prea) refab_load = tm_trpab_q;
    if (slot_rda) refab_load = tm_trdaact_q;
    if (slot_wra) refab_load = tm_twraact_q;
    if (slot_refpb) refab_load = tm_trfcpb_q;
  end

  always @(*) begin
    sre_load = CNT_ZERO;
    if (slot_pre) sre_load = tm_trppb_q;
    if (slot_prea) sre_load = tm_trpab_q;
    if (slot_rda) sre_load = tm_trdaact_q;
    if (slot_wra) sre_load = tm_twraact_q;
  end

  wire all_expire;
  wire nonmr_expire;
  wire mr_expire;
  wire refab_expire;
  wire sre_expire;
  wire pdx_expire;
  wire srx_expire;
  wire zql_expire;
  wire [7:0] chan_zero;

  mdc_timing_cnt #(
      .CNT_W(CNT_W)
  ) u_all_cnt (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_value(all_load),
      .expire_q  (all_expire),
      .zero_q    (chan_zero[0])
  );

  mdc_timing_cnt #(
      .CNT_W(CNT_W)
  ) u_nonmr_cnt (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_value(nonmr_load),
      .expire_q  (nonmr_expire),
      .zero_q    (chan_zero[1])
  );

  mdc_timing_cnt #(
      .CNT_W(CNT_W)
  ) u_mr_cnt (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_value(mr_load),
      .expire_q  (mr_expire),
      .zero_q    (chan_zero[2])
  );

  mdc_timing_cnt #(
      .CNT_W(CNT_W)
  ) u_refab_cnt (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_value(refab_load),
      .expire_q  (refab_expire),
      .zero_q    (chan_zero[3])
  );

  mdc_timing_cnt #(
      .CNT_W(CNT_W)
  ) u_sre_cnt (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_value(sre_load),
      .expire_q  (sre_expire),
      .zero_q    (chan_zero[4])
  );

  mdc_timing_cnt #(
      .CNT_W(CNT_W)
  ) u_pdx_cnt (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_value(pdx_load),
      .expire_q  (pdx_expire),
      .zero_q    (chan_zero[5])
  );

  mdc_timing_cnt #(
      .CNT_W(CNT_W)
  ) u_srx_cnt (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_value(srx_load),
      .expire_q  (srx_expire),
      .zero_q    (chan_zero[6])
  );

  mdc_timing_cnt #(
      .CNT_W(CNT_W)
  ) u_zql_cnt (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_value(zql_load),
      .expire_q  (zql_expire),
      .zero_q    (chan_zero[7])
  );

  // ==========================================================================
  // Four-activate window
  // ==========================================================================

  // Entry 0 is the most recent activate. Entries shift in issue order, so a
  // swap to a shorter tFAW cannot reorder the window.
  reg  [CNT_W-1:0] tm_faw0_q;
  reg  [CNT_W-1:0] tm_faw1_q;
  reg  [CNT_W-1:0] tm_faw2_q;
  reg  [CNT_W-1:0] tm_faw3_q;
  reg  [      3:2] tm_faw_exp_q;
  reg  [      3:0] tm_faw_zero_q;
  wire [CNT_W-1:0] faw0_dec = (tm_faw0_q == CNT_ZERO) ? CNT_ZERO : tm_faw0_q - CNT_ONE;
  wire [CNT_W-1:0] faw1_dec = (tm_faw1_q == CNT_ZERO) ? CNT_ZERO : tm_faw1_q - CNT_ONE;
  wire [CNT_W-1:0] faw2_dec = (tm_faw2_q == CNT_ZERO) ? CNT_ZERO : tm_faw2_q - CNT_ONE;
  wire [CNT_W-1:0] faw3_dec = (tm_faw3_q == CNT_ZERO) ? CNT_ZERO : tm_faw3_q - CNT_ONE;
  wire [CNT_W-1:0] faw0_d = slot_push ? tm_tfaw_q : faw0_dec;
  wire [CNT_W-1:0] faw1_d = slot_push ? faw0_dec : faw1_dec;
  wire [CNT_W-1:0] faw2_d = slot_push ? faw1_dec : faw2_dec;
  wire [CNT_W-1:0] faw3_d = slot_push ? faw2_dec : faw3_dec;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tm_faw0_q     <= CNT_ZERO;
      tm_faw1_q     <= CNT_ZERO;
      tm_faw2_q     <= CNT_ZERO;
      tm_faw3_q     <= CNT_ZERO;
      tm_faw_exp_q  <= 2'b11;
      tm_faw_zero_q <= 4'hf;
    end else begin
      tm_faw0_q     <= faw0_d;
      tm_faw1_q     <= faw1_d;
      tm_faw2_q     <= faw2_d;
      tm_faw3_q     <= faw3_d;
      tm_faw_exp_q  <= {faw3_d <= CNT_ONE, faw2_d <= CNT_ONE};
      tm_faw_zero_q <= {faw3_d == CNT_ZERO, faw2_d == CNT_ZERO, faw1_d == CNT_ZERO, faw0_d == CNT_ZERO};
    end
  end

  wire faw_ok = slot_push ? tm_faw_exp_q[2] : tm_faw_exp_q[3];

  // ==========================================================================
  // Slot corrections shared by every command
  // ==========================================================================

  wire slot_next_ok = !(slot_act && !tm_pair_act_q) &&
                      !((slot_rd || slot_wr) && !tm_pair_col_q) &&
                      !((slot_pre || slot_prea) && !tm_pair_pre_q) &&
                      !(slot_refab && !tm_pair_refab_q) &&
                      !(slot_refpb && !tm_pair_ref_q) &&
                      !(slot_mr && !tm_pair_mr_q) &&
                      !((slot_pde || slot_sre || slot_zqs) && !tm_pair_oth_q) &&
                      !(slot_pdx && !tm_pair_pdx_q) &&
                      !(slot_srx && !tm_pair_srx_q) &&
                      !(slot_zql && !tm_pair_zql_q);
  wire any_ok = all_expire && slot_next_ok;
  wire nonmr_ok = nonmr_expire && !(slot_mr && !tm_pair_tmrd_q);
  wire mr_ok = mr_expire && !(slot_mr && !tm_pair_tmrw_q);
  wire base_ok = state_free && any_ok && nonmr_ok;

  // ==========================================================================
  // Bank-group counters
  // ==========================================================================

  wire [MDC_NUM_BGS-1:0] rd_group_expire;
  wire [MDC_NUM_BGS-1:0] wr_group_expire;
  wire [MDC_NUM_BGS-1:0] rd_group_zero;
  wire [MDC_NUM_BGS-1:0] wr_group_zero;
  wire [MDC_NUM_BGS-1:0] rd_group_ok;
  wire [MDC_NUM_BGS-1:0] wr_group_ok;

  genvar group;
  generate
    for (group = 0; group < MDC_NUM_BGS; group = group + 1) begin : g_group
      localparam [MDC_BG_W-1:0] GROUP_ID = group;
      wire same_group = !tm_bank16_q && (slot_group == GROUP_ID);
      reg [CNT_W-1:0] rd_load;
      reg [CNT_W-1:0] wr_load;

      always @(*) begin
        rd_load = CNT_ZERO;
        wr_load = CNT_ZERO;
        if (slot_rd) begin
          rd_load = same_group ? tm_tccdl_q : tm_tccds_q;
          wr_load = tm_trtw_q;
        end
        if (slot_wr) begin
          rd_load = same_group ? tm_twtrl_q : tm_twtrs_q;
          wr_load = same_group ? tm_tccdl_q : tm_tccds_q;
        end
      end

      mdc_timing_cnt #(
          .CNT_W(CNT_W)
      ) u_rd_cnt (
          .clk       (clk),
          .rst_n     (rst_n),
          .load_value(rd_load),
          .expire_q  (rd_group_expire[group]),
          .zero_q    (rd_group_zero[group])
      );

      mdc_timing_cnt #(
          .CNT_W(CNT_W)
      ) u_wr_cnt (
          .clk       (clk),
          .rst_n     (rst_n),
          .load_value(wr_load),
          .expire_q  (wr_group_expire[group]),
          .zero_q    (wr_group_zero[group])
      );

      assign rd_group_ok[group] = rd_group_expire[group] &&
                                  !(slot_rd && same_group && !tm_pair_tccdl_q) &&
                                  !(slot_rd && !same_group && !tm_pair_tccds_q) &&
                                  !(slot_wr && same_group && !tm_pair_twtrl_q) &&
                                  !(slot_wr && !same_group && !tm_pair_twtrs_q);
      assign wr_group_ok[group] = wr_group_expire[group] &&
                                  !(slot_wr && same_group && !tm_pair_tccdl_q) &&
                                  !(slot_wr && !same_group && !tm_pair_tccds_q) &&
                                  !(slot_rd && !tm_pair_trtw_q);
    end
  endgenerate

  // ==========================================================================
  // Per-pair refresh counters
  // ==========================================================================

  wire [NUM_PAIRS-1:0] refpb_expire;
  wire [NUM_PAIRS-1:0] refpb_zero;
  wire [NUM_PAIRS-1:0] refpb_pair_ok;

  genvar pair;
  generate
    for (pair = 0; pair < NUM_PAIRS; pair = pair + 1) begin : g_pair
      localparam [PAIR_W-1:0] PAIR_ID = pair;
      wire in_pair = (slot_pair == PAIR_ID);
      wire far_faw = !in_pair && tm_refpb_faw_q;
      reg [CNT_W-1:0] load;

      always @(*) begin
        load = CNT_ZERO;
        if (slot_pre && in_pair) load = tm_trppb_q;
        if (slot_prea) load = tm_trpab_q;
        if (slot_rda && in_pair) load = tm_trdaact_q;
        if (slot_wra && in_pair) load = tm_twraact_q;
        if (slot_refpb) load = in_pair ? tm_tpbr2pbr_q : tm_far_refpb_q;
        if (slot_act && far_faw) load = tm_trrd_q;
      end

      mdc_timing_cnt #(
          .CNT_W(CNT_W)
      ) u_refpb_cnt (
          .clk       (clk),
          .rst_n     (rst_n),
          .load_value(load),
          .expire_q  (refpb_expire[pair]),
          .zero_q    (refpb_zero[pair])
      );

      assign refpb_pair_ok[pair] = refpb_expire[pair] &&
                                   (!tm_refpb_faw_q || faw_ok) &&
                                   !(slot_pre && in_pair && !tm_pair_trppb_q) &&
                                   !(slot_prea && !tm_pair_trpab_q) &&
                                   !(slot_rda && in_pair && !tm_pair_trdaact_q) &&
                                   !(slot_wra && in_pair && !tm_pair_twraact_q) &&
                                   !(slot_refpb && !tm_pair_tpbr2pbr_q) &&
                                   !((slot_refpb || slot_act) && far_faw && !tm_pair_trrd_q);
    end
  endgenerate

  // ==========================================================================
  // Per-bank counters and outputs
  // ==========================================================================

  wire [MDC_NUM_BANKS-1:0] act_zero;
  wire [MDC_NUM_BANKS-1:0] col_zero;
  wire [MDC_NUM_BANKS-1:0] mwr_zero;
  wire [MDC_NUM_BANKS-1:0] pre_zero;
  wire [MDC_NUM_BANKS-1:0] pre_expire;
  wire [MDC_NUM_BANKS-1:0] pre_slot_ok;

  genvar bank;
  generate
    for (bank = 0; bank < MDC_NUM_BANKS; bank = bank + 1) begin : g_bank
      localparam [MDC_BANK_W-1:0] BANK_ID = bank;
      localparam GROUP = bank / MDC_NUM_BGS;
      localparam PAIR = bank % NUM_PAIRS;
      wire same_bank = (slot_bank == BANK_ID);
      wire in_pair = (slot_pair == BANK_ID[PAIR_W-1:0]);
      wire act_expire;
      wire col_expire;
      wire mwr_expire;
      reg [CNT_W-1:0] act_load;
      reg [CNT_W-1:0] pre_load;
      wire [CNT_W-1:0] col_load = (slot_act && same_bank) ? tm_trcd_q : CNT_ZERO;
      wire [CNT_W-1:0] mwr_load = (slot_wr && same_bank) ? tm_tccdmw_q : CNT_ZERO;

      // Load values
      always @(*) begin
        act_load = CNT_ZERO;
        if (slot_act) act_load = same_bank ? tm_trc_q : tm_trrd_q;
        if (slot_pre && same_bank) act_load = tm_trppb_q;
        if (slot_prea) act_load = tm_trpab_q;
        if (slot_rda && same_bank) act_load = tm_trdaact_q;
        if (slot_wra && same_bank) act_load = tm_twraact_q;
        if (slot_refpb) act_load = in_pair ? tm_trfcpb_q : tm_far_act_q;
      end

      always @(*) begin
        pre_load = CNT_ZERO;
        if (slot_act && same_bank) pre_load = tm_tras_q;
        if (slot_rd && same_bank) pre_load = slot_ap ? tm_rda_pre_q : tm_trtp_q;
        if (slot_wr && same_bank) pre_load = slot_ap ? tm_wra_pre_q : tm_twtp_q;
        if (slot_pre || slot_prea) pre_load = tm_tppd_q;
      end

      // Counters
      mdc_timing_cnt #(
          .CNT_W(CNT_W)
      ) u_act_cnt (
          .clk       (clk),
          .rst_n     (rst_n),
          .load_value(act_load),
          .expire_q  (act_expire),
          .zero_q    (act_zero[bank])
      );

      mdc_timing_cnt #(
          .CNT_W(CNT_W)
      ) u_col_cnt (
          .clk       (clk),
          .rst_n     (rst_n),
          .load_value(col_load),
          .expire_q  (col_expire),
          .zero_q    (col_zero[bank])
      );

      mdc_timing_cnt #(
          .CNT_W(CNT_W)
      ) u_mwr_cnt (
          .clk       (clk),
          .rst_n     (rst_n),
          .load_value(mwr_load),
          .expire_q  (mwr_expire),
          .zero_q    (mwr_zero[bank])
      );

      mdc_timing_cnt #(
          .CNT_W(CNT_W)
      ) u_pre_cnt (
          .clk       (clk),
          .rst_n     (rst_n),
          .load_value(pre_load),
          .expire_q  (pre_expire[bank]),
          .zero_q    (pre_zero[bank])
      );

      // Outputs
      wire col_ok = base_ok && col_expire && !(slot_act && same_bank && !tm_pair_trcd_q);
      wire wr_ok = col_ok && wr_group_ok[GROUP];

      assign tm_act_ok[bank] = base_ok && act_expire && faw_ok &&
                               !(slot_act && same_bank && !tm_pair_trc_q) &&
                               !(slot_act && !same_bank && !tm_pair_trrd_q) &&
                               !(slot_pre && same_bank && !tm_pair_trppb_q) &&
                               !(slot_prea && !tm_pair_trpab_q) &&
                               !(slot_rda && same_bank && !tm_pair_trdaact_q) &&
                               !(slot_wra && same_bank && !tm_pair_twraact_q) &&
                               !(slot_refpb && in_pair && !tm_pair_trfcpb_q) &&
                               !(slot_refpb && !in_pair && !tm_pair_far_act_q);
      assign tm_rd_ok[bank] = col_ok && rd_group_ok[GROUP];
      assign tm_wr_ok[bank] = wr_ok;
      assign tm_mwr_ok[bank] = wr_ok && mwr_expire &&
                               !(slot_wr && same_bank && !tm_pair_tccdmw_q);
      assign pre_slot_ok[bank] = !(slot_act && same_bank && !tm_pair_tras_q) &&
                                 !(slot_rd && same_bank && !tm_pair_trtp_q) &&
                                 !(slot_rda && same_bank && !tm_pair_trdaact_q) &&
                                 !(slot_wr && same_bank && !tm_pair_twtp_q) &&
                                 !(slot_wra && same_bank && !tm_pair_twraact_q);
      assign tm_pre_ok[bank] = base_ok && pre_expire[bank] && pre_slot_ok[bank] &&
                               !((slot_pre || slot_prea) && !tm_pair_tppd_q);
      assign tm_refpb_ok[bank] = base_ok && refpb_pair_ok[PAIR];
    end
  endgenerate

  // ==========================================================================
  // Channel command outputs
  // ==========================================================================

  assign tm_prea_ok = base_ok && (&pre_expire) && (&pre_slot_ok) &&
                      !((slot_pre || slot_prea) && !tm_pair_tppd_q);
  assign tm_refab_ok = base_ok && refab_expire &&
                       !(slot_pre && !tm_pair_trppb_q) &&
                       !(slot_prea && !tm_pair_trpab_q) &&
                       !(slot_rda && !tm_pair_trdaact_q) &&
                       !(slot_wra && !tm_pair_twraact_q) &&
                       !(slot_refpb && !tm_pair_trfcpb_q);
  assign tm_mrw_ok = state_free && any_ok && mr_ok;
  assign tm_mrr_ok = state_free && any_ok && mr_ok;
  assign tm_pde_ok = base_ok;
  assign tm_pdx_ok = pd_now && !sr_now && any_ok && nonmr_ok && pdx_expire &&
                     !(slot_pde && !tm_pair_tcke_q);
  assign tm_sre_ok = base_ok && sre_expire &&
                     !(slot_pre && !tm_pair_trppb_q) &&
                     !(slot_prea && !tm_pair_trpab_q) &&
                     !(slot_rda && !tm_pair_trdaact_q) &&
                     !(slot_wra && !tm_pair_twraact_q);
  assign tm_srx_ok = sr_now && !pd_now && any_ok && nonmr_ok && srx_expire &&
                     !(slot_sre && !tm_pair_tsr_q);
  assign tm_zqs_ok = base_ok;
  assign tm_zql_ok = base_ok && zql_expire && !(slot_zqs && !tm_pair_tzqcal_q);

  assign tm_idle = !slot_valid && (&chan_zero) && (&tm_faw_zero_q) &&
                   (&rd_group_zero) && (&wr_group_zero) && (&refpb_zero) &&
                   (&act_zero) && (&col_zero) && (&mwr_zero) && (&pre_zero);

endmodule
