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
    input  wire [SET_W-1:0]  tset_active,
    // The derived set follows tset_active every cycle, so the swap pulse is
    // only checked in the bound checker.
    /* verilator lint_off UNUSEDSIGNAL */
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

  // ==========================================================================
  // Derived set stage
  // ==========================================================================

  // The set is re-derived every cycle. A swap is followed by at least four
  // empty slot cycles, so the one-cycle lag never meets a command.
  wire [11:0] ts_trcd = field(tset_active, TS_TRCD_LSB, TS_TRCD_W);
  wire [11:0] ts_tras = field(tset_active, TS_TRAS_LSB, TS_TRAS_W);
  wire [11:0] ts_trc = field(tset_active, TS_TRC_LSB, TS_TRC_W);
  wire [11:0] ts_trppb = field(tset_active, TS_TRPPB_LSB, TS_TRPPB_W);
  wire [11:0] ts_trpab = field(tset_active, TS_TRPAB_LSB, TS_TRPAB_W);
  wire [11:0] ts_trrd = field(tset_active, TS_TRRD_LSB, TS_TRRD_W);
  wire [11:0] ts_tfaw = field(tset_active, TS_TFAW_LSB, TS_TFAW_W);
  wire [11:0] ts_tppd = field(tset_active, TS_TPPD_LSB, TS_TPPD_W);
  wire [11:0] ts_tccdl = field(tset_active, TS_TCCDL_LSB, TS_TCCDL_W);
  wire [11:0] ts_tccds = field(tset_active, TS_TCCDS_LSB, TS_TCCDS_W);
  wire [11:0] ts_tccdmw = field(tset_active, TS_TCCDMW_LSB, TS_TCCDMW_W);
  wire [11:0] ts_trtw = field(tset_active, TS_TRTW_LSB, TS_TRTW_W);
  wire [11:0] ts_twtrl = field(tset_active, TS_TWTRL_LSB, TS_TWTRL_W);
  wire [11:0] ts_twtrs = field(tset_active, TS_TWTRS_LSB, TS_TWTRS_W);
  wire [11:0] ts_trtp = field(tset_active, TS_TRTP_LSB, TS_TRTP_W);
  wire [11:0] ts_twtp = field(tset_active, TS_TWTP_LSB, TS_TWTP_W);
  wire [11:0] ts_trdaact = field(tset_active, TS_TRDAACT_LSB, TS_TRDAACT_W);
  wire [11:0] ts_twraact = field(tset_active, TS_TWRAACT_LSB, TS_TWRAACT_W);
  wire [11:0] ts_tmrw = field(tset_active, TS_TMRW_LSB, TS_TMRW_W);
  wire [11:0] ts_tmrd = field(tset_active, TS_TMRD_LSB, TS_TMRD_W);
  wire [11:0] ts_trfcab = field(tset_active, TS_TRFCAB_LSB, TS_TRFCAB_W);
  wire [11:0] ts_trfcpb = field(tset_active, TS_TRFCPB_LSB, TS_TRFCPB_W);
  wire [11:0] ts_tpbr2pbr = field(tset_active, TS_TPBR2PBR_LSB, TS_TPBR2PBR_W);
  wire [11:0] ts_tpbr2act = field(tset_active, TS_TPBR2ACT_LSB, TS_TPBR2ACT_W);
  wire [11:0] ts_txp = field(tset_active, TS_TXP_LSB, TS_TXP_W);
  wire [11:0] ts_tcke = field(tset_active, TS_TCKE_LSB, TS_TCKE_W);
  wire [11:0] ts_tsr = field(tset_active, TS_TSR_LSB, TS_TSR_W);
  wire [11:0] ts_txsr = field(tset_active, TS_TXSR_LSB, TS_TXSR_W);
  wire [11:0] ts_tzqlat = field(tset_active, TS_TZQLAT_LSB, TS_TZQLAT_W);
  wire [11:0] ts_tzqcal = field(tset_active, TS_TZQCAL_LSB, TS_TZQCAL_W);
  wire [11:0] ts_caact = field(tset_active, TS_CAACT_LSB, TS_CAACT_W);
  wire [11:0] ts_cacol = field(tset_active, TS_CACOL_LSB, TS_CACOL_W);
  wire [11:0] ts_capre = field(tset_active, TS_CAPRE_LSB, TS_CAPRE_W);
  wire [11:0] ts_caref = field(tset_active, TS_CAREF_LSB, TS_CAREF_W);
  wire [11:0] ts_camr = field(tset_active, TS_CAMR_LSB, TS_CAMR_W);
  wire [11:0] ts_caoth = field(tset_active, TS_CAOTH_LSB, TS_CAOTH_W);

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

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tm_trcd_q          <= CNT_ZERO;
      tm_tras_q          <= CNT_ZERO;
      tm_trc_q           <= CNT_ZERO;
      tm_trppb_q         <= CNT_ZERO;
      tm_trpab_q         <= CNT_ZERO;
      tm_trrd_q          <= CNT_ZERO;
      tm_tfaw_q          <= CNT_ZERO;
      tm_tppd_q          <= CNT_ZERO;
      tm_tccdl_q         <= CNT_ZERO;
      tm_tccds_q         <= CNT_ZERO;
      tm_tccdmw_q        <= CNT_ZERO;
      tm_trtw_q          <= CNT_ZERO;
      tm_twtrl_q         <= CNT_ZERO;
      tm_twtrs_q         <= CNT_ZERO;
      tm_trtp_q          <= CNT_ZERO;
      tm_twtp_q          <= CNT_ZERO;
      tm_rda_pre_q       <= CNT_ZERO;
      tm_wra_pre_q       <= CNT_ZERO;
      tm_trdaact_q       <= CNT_ZERO;
      tm_twraact_q       <= CNT_ZERO;
      tm_tmrw_q          <= CNT_ZERO;
      tm_tmrd_q          <= CNT_ZERO;
      tm_trfcpb_q        <= CNT_ZERO;
      tm_tpbr2pbr_q      <= CNT_ZERO;
      tm_far_act_q       <= CNT_ZERO;
      tm_far_refpb_q     <= CNT_ZERO;
      tm_tcke_q          <= CNT_ZERO;
      tm_tsr_q           <= CNT_ZERO;
      tm_tzqcal_q        <= CNT_ZERO;
      tm_caact_q         <= CNT_ZERO;
      tm_cacol_q         <= CNT_ZERO;
      tm_capre_q         <= CNT_ZERO;
      tm_caref_q         <= CNT_ZERO;
      tm_camr_q          <= CNT_ZERO;
      tm_caoth_q         <= CNT_ZERO;
      tm_refab_all_q     <= CNT_ZERO;
      tm_pdx_all_q       <= CNT_ZERO;
      tm_srx_all_q       <= CNT_ZERO;
      tm_zql_all_q       <= CNT_ZERO;
      tm_pair_trcd_q     <= 1'b0;
      tm_pair_tras_q     <= 1'b0;
      tm_pair_trc_q      <= 1'b0;
      tm_pair_trppb_q    <= 1'b0;
      tm_pair_trpab_q    <= 1'b0;
      tm_pair_trrd_q     <= 1'b0;
      tm_pair_tppd_q     <= 1'b0;
      tm_pair_tccdl_q    <= 1'b0;
      tm_pair_tccds_q    <= 1'b0;
      tm_pair_tccdmw_q   <= 1'b0;
      tm_pair_trtw_q     <= 1'b0;
      tm_pair_twtrl_q    <= 1'b0;
      tm_pair_twtrs_q    <= 1'b0;
      tm_pair_trtp_q     <= 1'b0;
      tm_pair_twtp_q     <= 1'b0;
      tm_pair_trdaact_q  <= 1'b0;
      tm_pair_twraact_q  <= 1'b0;
      tm_pair_tmrw_q     <= 1'b0;
      tm_pair_tmrd_q     <= 1'b0;
      tm_pair_trfcpb_q   <= 1'b0;
      tm_pair_tpbr2pbr_q <= 1'b0;
      tm_pair_far_act_q  <= 1'b0;
      tm_pair_tcke_q     <= 1'b0;
      tm_pair_tsr_q      <= 1'b0;
      tm_pair_tzqcal_q   <= 1'b0;
      tm_pair_act_q      <= 1'b0;
      tm_pair_col_q      <= 1'b0;
      tm_pair_pre_q      <= 1'b0;
      tm_pair_refab_q    <= 1'b0;
      tm_pair_ref_q      <= 1'b0;
      tm_pair_mr_q       <= 1'b0;
      tm_pair_oth_q      <= 1'b0;
      tm_pair_pdx_q      <= 1'b0;
      tm_pair_srx_q      <= 1'b0;
      tm_pair_zql_q      <= 1'b0;
      tm_bank16_q        <= 1'b0;
      tm_refpb_faw_q     <= 1'b0;
    end else begin
      tm_trcd_q          <= spacing_m1(ts_trcd);
      tm_tras_q          <= spacing_m1(ts_tras);
      tm_trc_q           <= spacing_m1(ts_trc);
      tm_trppb_q         <= spacing_m1(ts_trppb);
      tm_trpab_q         <= spacing_m1(ts_trpab);
      tm_trrd_q          <= trrd_m1;
      tm_tfaw_q          <= spacing_m1(ts_tfaw);
      tm_tppd_q          <= spacing_m1(ts_tppd);
      tm_tccdl_q         <= spacing_m1(ts_tccdl);
      tm_tccds_q         <= spacing_m1(ts_tccds);
      tm_tccdmw_q        <= spacing_m1(ts_tccdmw);
      tm_trtw_q          <= spacing_m1(ts_trtw);
      tm_twtrl_q         <= spacing_m1(ts_twtrl);
      tm_twtrs_q         <= spacing_m1(ts_twtrs);
      tm_trtp_q          <= spacing_m1(ts_trtp);
      tm_twtp_q          <= spacing_m1(ts_twtp);
      tm_rda_pre_q       <= max_value(spacing_m1(ts_trtp), spacing_m1(ts_trdaact));
      tm_wra_pre_q       <= max_value(spacing_m1(ts_twtp), spacing_m1(ts_twraact));
      tm_trdaact_q       <= spacing_m1(ts_trdaact);
      tm_twraact_q       <= spacing_m1(ts_twraact);
      tm_tmrw_q          <= spacing_m1(ts_tmrw);
      tm_tmrd_q          <= spacing_m1(ts_tmrd);
      tm_trfcpb_q        <= spacing_m1(ts_trfcpb);
      tm_tpbr2pbr_q      <= spacing_m1(ts_tpbr2pbr);
      tm_far_act_q       <= max_value(spacing_m1(ts_tpbr2act), faw_trrd_m1);
      tm_far_refpb_q     <= max_value(spacing_m1(ts_tpbr2pbr), faw_trrd_m1);
      tm_tcke_q          <= spacing_m1(ts_tcke);
      tm_tsr_q           <= spacing_m1(ts_tsr);
      tm_tzqcal_q        <= spacing_m1(ts_tzqcal);
      tm_caact_q         <= spacing_m1(ts_caact);
      tm_cacol_q         <= spacing_m1(ts_cacol);
      tm_capre_q         <= spacing_m1(ts_capre);
      tm_caref_q         <= spacing_m1(ts_caref);
      tm_camr_q          <= spacing_m1(ts_camr);
      tm_caoth_q         <= caoth_m1;
      tm_refab_all_q     <= max_value(spacing_m1(ts_caref), spacing_m1(ts_trfcab));
      tm_pdx_all_q       <= max_value(caoth_m1, spacing_m1(ts_txp));
      tm_srx_all_q       <= max_value(caoth_m1, spacing_m1(ts_txsr));
      tm_zql_all_q       <= max_value(caoth_m1, spacing_m1(ts_tzqlat));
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
  reg  [CNT_W-1:0] tm_faw_q     [0:3];
  reg  [      3:2] tm_faw_exp_q;
  reg  [      3:0] tm_faw_zero_q;
  reg  [CNT_W-1:0] faw_dec      [0:3];
  reg  [CNT_W-1:0] faw_d        [0:3];
  integer entry;

  always @(*) begin
    for (entry = 0; entry < 4; entry = entry + 1) begin
      faw_dec[entry] = (tm_faw_q[entry] == CNT_ZERO) ? CNT_ZERO : tm_faw_q[entry] - CNT_ONE;
    end
    faw_d[0] = slot_push ? tm_tfaw_q : faw_dec[0];
    for (entry = 1; entry < 4; entry = entry + 1) begin
      faw_d[entry] = slot_push ? faw_dec[entry-1] : faw_dec[entry];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (entry = 0; entry < 4; entry = entry + 1) begin
        tm_faw_q[entry] <= CNT_ZERO;
      end
      tm_faw_exp_q  <= 2'b11;
      tm_faw_zero_q <= 4'hf;
    end else begin
      for (entry = 0; entry < 4; entry = entry + 1) begin
        tm_faw_q[entry]      <= faw_d[entry];
        tm_faw_zero_q[entry] <= (faw_d[entry] == CNT_ZERO);
      end
      tm_faw_exp_q[2] <= (faw_d[2] <= CNT_ONE);
      tm_faw_exp_q[3] <= (faw_d[3] <= CNT_ONE);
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
                     !(slot_prea && !tm_pair_trpab_q);
  assign tm_srx_ok = sr_now && !pd_now && any_ok && nonmr_ok && srx_expire &&
                     !(slot_sre && !tm_pair_tsr_q);
  assign tm_zqs_ok = base_ok;
  assign tm_zql_ok = base_ok && zql_expire && !(slot_zqs && !tm_pair_tzqcal_q);

  assign tm_idle = !slot_valid && (&chan_zero) && (&tm_faw_zero_q) &&
                   (&rd_group_zero) && (&wr_group_zero) && (&refpb_zero) &&
                   (&act_zero) && (&col_zero) && (&mwr_zero) && (&pre_zero);

endmodule
