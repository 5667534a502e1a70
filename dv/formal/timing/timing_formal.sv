// ============================================================================
// timing_formal.sv : formal harness for the bank timing engine
// ============================================================================

module timing_formal #(
    parameter CNT_W = 4
) (
    input wire       clk,
    input wire [30*CNT_W-1:0] field_in,
    input wire [11:0]  ca_in,
    input wire         bank16_in,
    input wire         refpb_faw_in,
    input wire [3:0]   check_bank_in,
    input wire       slot_valid,
    input wire [4:0] slot_op,
    input wire [3:0] slot_bank,
    input wire       slot_ap
);

`include "mdc_defs.vh"
`include "mdc_tset.vh"

  localparam DIST_W = CNT_W + 1;
  localparam NUM_FIELDS = 30;
  localparam NUM_CA = 6;

  // ==========================================================================
  // Symbolic set, configuration and checked bank
  // ==========================================================================

  // Free inputs held constant from the first cycle on
  wire [NUM_FIELDS*CNT_W-1:0] field_any = field_in;
  wire [NUM_CA*2-1:0]         ca_any = ca_in;
  wire                        bank16_any = bank16_in;
  wire                        refpb_faw_any = refpb_faw_in;
  wire [3:0]                  check_bank = check_bank_in;
  reg  [NUM_FIELDS*CNT_W-1:0] field_q;
  reg  [NUM_CA*2-1:0]         ca_q;
  reg                         bank16_q;
  reg                         refpb_faw_q;
  reg  [3:0]                  check_bank_q;

  always @(posedge clk) begin
    field_q      <= field_in;
    ca_q         <= ca_in;
    bank16_q     <= bank16_in;
    refpb_faw_q  <= refpb_faw_in;
    check_bank_q <= check_bank_in;
  end

  // Every spacing fits the counter, so no field is clamped
  reg [TSET_W-1:0] tset_active;

  always @(*) begin
    tset_active = {TSET_W{1'b0}};
    tset_active[TS_TRCD_LSB+:CNT_W] = field_any[0*CNT_W+:CNT_W];
    tset_active[TS_TRAS_LSB+:CNT_W] = field_any[1*CNT_W+:CNT_W];
    tset_active[TS_TRC_LSB+:CNT_W] = field_any[2*CNT_W+:CNT_W];
    tset_active[TS_TRPPB_LSB+:CNT_W] = field_any[3*CNT_W+:CNT_W];
    tset_active[TS_TRPAB_LSB+:CNT_W] = field_any[4*CNT_W+:CNT_W];
    tset_active[TS_TRRD_LSB+:CNT_W] = field_any[5*CNT_W+:CNT_W];
    tset_active[TS_TFAW_LSB+:CNT_W] = field_any[6*CNT_W+:CNT_W];
    tset_active[TS_TPPD_LSB+:CNT_W] = field_any[7*CNT_W+:CNT_W];
    tset_active[TS_TCCDL_LSB+:CNT_W] = field_any[8*CNT_W+:CNT_W];
    tset_active[TS_TCCDS_LSB+:CNT_W] = field_any[9*CNT_W+:CNT_W];
    tset_active[TS_TCCDMW_LSB+:CNT_W] = field_any[10*CNT_W+:CNT_W];
    tset_active[TS_TRTW_LSB+:CNT_W] = field_any[11*CNT_W+:CNT_W];
    tset_active[TS_TWTRL_LSB+:CNT_W] = field_any[12*CNT_W+:CNT_W];
    tset_active[TS_TWTRS_LSB+:CNT_W] = field_any[13*CNT_W+:CNT_W];
    tset_active[TS_TRTP_LSB+:CNT_W] = field_any[14*CNT_W+:CNT_W];
    tset_active[TS_TWTP_LSB+:CNT_W] = field_any[15*CNT_W+:CNT_W];
    tset_active[TS_TRDAACT_LSB+:CNT_W] = field_any[16*CNT_W+:CNT_W];
    tset_active[TS_TWRAACT_LSB+:CNT_W] = field_any[17*CNT_W+:CNT_W];
    tset_active[TS_TMRW_LSB+:CNT_W] = field_any[18*CNT_W+:CNT_W];
    tset_active[TS_TMRD_LSB+:CNT_W] = field_any[19*CNT_W+:CNT_W];
    tset_active[TS_TRFCAB_LSB+:CNT_W] = field_any[20*CNT_W+:CNT_W];
    tset_active[TS_TRFCPB_LSB+:CNT_W] = field_any[21*CNT_W+:CNT_W];
    tset_active[TS_TPBR2PBR_LSB+:CNT_W] = field_any[22*CNT_W+:CNT_W];
    tset_active[TS_TPBR2ACT_LSB+:CNT_W] = field_any[23*CNT_W+:CNT_W];
    tset_active[TS_TXP_LSB+:CNT_W] = field_any[24*CNT_W+:CNT_W];
    tset_active[TS_TCKE_LSB+:CNT_W] = field_any[25*CNT_W+:CNT_W];
    tset_active[TS_TSR_LSB+:CNT_W] = field_any[26*CNT_W+:CNT_W];
    tset_active[TS_TXSR_LSB+:CNT_W] = field_any[27*CNT_W+:CNT_W];
    tset_active[TS_TZQLAT_LSB+:CNT_W] = field_any[28*CNT_W+:CNT_W];
    tset_active[TS_TZQCAL_LSB+:CNT_W] = field_any[29*CNT_W+:CNT_W];
    tset_active[TS_CAACT_LSB+:2] = ca_any[0*2+:2];
    tset_active[TS_CACOL_LSB+:2] = ca_any[1*2+:2];
    tset_active[TS_CAPRE_LSB+:2] = ca_any[2*2+:2];
    tset_active[TS_CAREF_LSB+:2] = ca_any[3*2+:2];
    tset_active[TS_CAMR_LSB+:2] = ca_any[4*2+:2];
    tset_active[TS_CAOTH_LSB+:2] = ca_any[5*2+:2];
  end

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

  // No command is placed in the slot while the channel is in reset
  always @(*) begin
    if (init_q) assume (!rst_n);
    if (!rst_n) assume (!slot_valid);

    // Commands go to the checked bank, its refresh pair, a bank of its own
    // group and a bank of another group and pair, which covers every bank
    // relation of the rules. The other banks are symmetric and stay idle.
    assume ((slot_bank == check_bank) || (slot_bank == (check_bank ^ 4'd8)) ||
            (slot_bank == (check_bank ^ 4'd1)) || (slot_bank == (check_bank ^ 4'd4)));
    if (!init_q) begin
      assume (field_in == field_q);
      assume (ca_in == ca_q);
      assume (bank16_in == bank16_q);
      assume (refpb_faw_in == refpb_faw_q);
      assume (check_bank_in == check_bank_q);
    end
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
