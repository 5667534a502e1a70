// ============================================================================
// timing_formal.sv : formal harness for the bank timing engine
// ============================================================================

module timing_formal (
    input wire       clk,
    input wire       slot_valid,
    input wire [4:0] slot_op,
    input wire [3:0] slot_bank,
    input wire       slot_ap
);

`include "mdc_defs.vh"
`include "mdc_tset.vh"

  localparam CNT_W = 4;
  localparam DIST_W = 5;

  // ==========================================================================
  // Symbolic set, configuration and checked bank
  // ==========================================================================

  (* anyconst *) reg [TSET_W-1:0] tset_any;
  (* anyconst *) reg              bank16_any;
  (* anyconst *) reg              refpb_faw_any;
  (* anyconst *) reg [3:0]        check_bank;

  // Every spacing fits the counter, so no field is clamped
  localparam [TSET_W-1:0] FIT_MASK =
      ({{(TSET_W - CNT_W) {1'b0}}, {CNT_W{1'b1}}} << TS_TRCD_LSB) |
      ({{(TSET_W - CNT_W) {1'b0}}, {CNT_W{1'b1}}} << TS_TRAS_LSB) |
      ({{(TSET_W - CNT_W) {1'b0}}, {CNT_W{1'b1}}} << TS_TRC_LSB) |
      ({{(TSET_W - CNT_W) {1'b0}}, {CNT_W{1'b1}}} << TS_TRPPB_LSB) |
      ({{(TSET_W - CNT_W) {1'b0}}, {CNT_W{1'b1}}} << TS_TRPAB_LSB) |
      ({{(TSET_W - CNT_W) {1'b0}}, {CNT_W{1'b1}}} << TS_TRRD_LSB) |
      ({{(TSET_W - CNT_W) {1'b0}}, {CNT_W{1'b1}}} << TS_TFAW_LSB) |
      ({{(TSET_W - CNT_W) {1'b0}}, {CNT_W{1'b1}}} << TS_TPPD_LSB) |
      ({{(TSET_W - CNT_W) {1'b0}}, {CNT_W{1'b1}}} << TS_TCCDL_LSB) |
      ({{(TSET_W - CNT_W) {1'b0}}, {CNT_W{1'b1}}} << TS_TCCDS_LSB) |
      ({{(TSET_W - CNT_W) {1'b0}}, {CNT_W{1'b1}}} << TS_TCCDMW_LSB) |
      ({{(TSET_W - CNT_W) {1'b0}}, {CNT_W{1'b1}}} << TS_TRTW_LSB) |
      ({{(TSET_W - CNT_W) {1'b0}}, {CNT_W{1'b1}}} << TS_TWTRL_LSB) |
      ({{(TSET_W - CNT_W) {1'b0}}, {CNT_W{1'b1}}} << TS_TWTRS_LSB) |
      ({{(TSET_W - CNT_W) {1'b0}}, {CNT_W{1'b1}}} << TS_TRTP_LSB) |
      ({{(TSET_W - CNT_W) {1'b0}}, {CNT_W{1'b1}}} << TS_TWTP_LSB) |
      ({{(TSET_W - CNT_W) {1'b0}}, {CNT_W{1'b1}}} << TS_TRDAACT_LSB) |
      ({{(TSET_W - CNT_W) {1'b0}}, {CNT_W{1'b1}}} << TS_TWRAACT_LSB) |
      ({{(TSET_W - CNT_W) {1'b0}}, {CNT_W{1'b1}}} << TS_TMRW_LSB) |
      ({{(TSET_W - CNT_W) {1'b0}}, {CNT_W{1'b1}}} << TS_TMRD_LSB) |
      ({{(TSET_W - CNT_W) {1'b0}}, {CNT_W{1'b1}}} << TS_TRFCAB_LSB) |
      ({{(TSET_W - CNT_W) {1'b0}}, {CNT_W{1'b1}}} << TS_TRFCPB_LSB) |
      ({{(TSET_W - CNT_W) {1'b0}}, {CNT_W{1'b1}}} << TS_TPBR2PBR_LSB) |
      ({{(TSET_W - CNT_W) {1'b0}}, {CNT_W{1'b1}}} << TS_TPBR2ACT_LSB) |
      ({{(TSET_W - CNT_W) {1'b0}}, {CNT_W{1'b1}}} << TS_TXP_LSB) |
      ({{(TSET_W - CNT_W) {1'b0}}, {CNT_W{1'b1}}} << TS_TCKE_LSB) |
      ({{(TSET_W - CNT_W) {1'b0}}, {CNT_W{1'b1}}} << TS_TSR_LSB) |
      ({{(TSET_W - CNT_W) {1'b0}}, {CNT_W{1'b1}}} << TS_TXSR_LSB) |
      ({{(TSET_W - CNT_W) {1'b0}}, {CNT_W{1'b1}}} << TS_TZQLAT_LSB) |
      ({{(TSET_W - CNT_W) {1'b0}}, {CNT_W{1'b1}}} << TS_TZQCAL_LSB) |
      ({{(TSET_W - 12) {1'b0}}, 12'hfff} << TS_CAACT_LSB);

  wire [TSET_W-1:0] tset_active = tset_any & FIT_MASK;

  // ==========================================================================
  // Reset for the first cycle only
  // ==========================================================================

  reg init_q = 1'b1;
  reg rst_n_q = 1'b0;

  always @(posedge clk) begin
    init_q  <= 1'b0;
    rst_n_q <= 1'b1;
  end

  wire rst_n = rst_n_q;

  always @(*) begin
    if (init_q) assume (!rst_n);
  end

  // ==========================================================================
  // Engine and checker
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
  wire        tm_idle;

  mdc_timing #(
      .CNT_W(CNT_W)
  ) u_timing (
      .clk          (clk),
      .rst_n        (rst_n),
      .tset_active  (tset_active),
      .tset_swap    (1'b0),
      .cfg_bank16   (bank16_any),
      .cfg_refpb_faw(refpb_faw_any),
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

  mdc_timing_chk #(
      .CNT_W   (CNT_W),
      .DIST_W  (DIST_W),
      .SYMBOLIC(1)
  ) u_chk (
      .clk          (clk),
      .rst_n        (rst_n),
      .tset_active  (tset_active),
      .tset_swap    (1'b0),
      .cfg_bank16   (bank16_any),
      .cfg_refpb_faw(refpb_faw_any),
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
      .check_bank   (check_bank)
  );

endmodule
