// ============================================================================
// mdc_timing_bank.v : per-bank counters and legality of one bank
// ============================================================================

module mdc_timing_bank #(
    parameter CNT_W = 12
) (
    clk,
    rst_n,
    tm_load,
    tm_long,
    slot_act,
    slot_rd,
    slot_wr,
    slot_pre,
    slot_prea,
    slot_refpb,
    slot_ap,
    same_bank,
    in_pair,
    base_ready,
    rd_group_ready,
    wr_group_ready,
    base_mask,
    rd_group_mask,
    wr_group_mask,
    faw_ok,
    tm_act_ok,
    tm_rd_ok,
    tm_wr_ok,
    tm_mwr_ok,
    tm_pre_ok,
    pre_ready,
    bank_drained
);

`include "mdc_timing.vh"

  localparam LOAD_W = TM_NUM_LOADS * CNT_W;
  localparam [CNT_W-1:0] CNT_ZERO = {CNT_W{1'b0}};

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;

  // Only the bank entries of the table are read here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LOAD_W-1:0] tm_load;
  input wire [TM_NUM_LOADS-1:0] tm_long;
  /* verilator lint_on UNUSEDSIGNAL */

  // Slot decode, RD and WR include their auto-precharge forms
  input wire slot_act;
  input wire slot_rd;
  input wire slot_wr;
  input wire slot_pre;
  input wire slot_prea;
  input wire slot_refpb;
  input wire slot_ap;
  input wire same_bank;
  input wire in_pair;

  // Channel and bank-group terms
  input wire base_ready;
  input wire rd_group_ready;
  input wire wr_group_ready;
  input wire base_mask;
  input wire rd_group_mask;
  input wire wr_group_mask;
  input wire faw_ok;

  output wire tm_act_ok;
  output wire tm_rd_ok;
  output wire tm_wr_ok;
  output wire tm_mwr_ok;
  output wire tm_pre_ok;
  output wire pre_ready;
  output wire bank_drained;

  // ==========================================================================
  // Table entries
  // ==========================================================================

  wire [CNT_W-1:0] ld_trcd = tm_load[TM_TRCD*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_tras = tm_load[TM_TRAS*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_trc = tm_load[TM_TRC*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_trppb = tm_load[TM_TRPPB*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_trpab = tm_load[TM_TRPAB*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_trrd = tm_load[TM_TRRD*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_tppd = tm_load[TM_TPPD*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_tccdmw = tm_load[TM_TCCDMW*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_trtp = tm_load[TM_TRTP*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_twtp = tm_load[TM_TWTP*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_rda_pre = tm_load[TM_RDA_PRE*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_wra_pre = tm_load[TM_WRA_PRE*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_trdaact = tm_load[TM_TRDAACT*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_twraact = tm_load[TM_TWRAACT*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_trfcpb = tm_load[TM_TRFCPB*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_far_act = tm_load[TM_FAR_ACT*CNT_W+:CNT_W];

  wire slot_rda = slot_rd && slot_ap;
  wire slot_wra = slot_wr && slot_ap;

  // ==========================================================================
  // Counters
  // ==========================================================================

  reg [CNT_W-1:0] act_load;
  reg [CNT_W-1:0] pre_load;
  wire [CNT_W-1:0] col_load = (slot_act && same_bank) ? ld_trcd : CNT_ZERO;
  wire [CNT_W-1:0] mwr_load = (slot_wr && same_bank) ? ld_tccdmw : CNT_ZERO;

  always @(*) begin
    act_load = CNT_ZERO;
    if (slot_act) act_load = same_bank ? ld_trc : ld_trrd;
    if (slot_pre && same_bank) act_load = ld_trppb;
    if (slot_prea) act_load = ld_trpab;
    if (slot_rda && same_bank) act_load = ld_trdaact;
    if (slot_wra && same_bank) act_load = ld_twraact;
    if (slot_refpb) act_load = in_pair ? ld_trfcpb : ld_far_act;
  end

  always @(*) begin
    pre_load = CNT_ZERO;
    if (slot_act && same_bank) pre_load = ld_tras;
    if (slot_rd && same_bank) pre_load = slot_ap ? ld_rda_pre : ld_trtp;
    if (slot_wr && same_bank) pre_load = slot_ap ? ld_wra_pre : ld_twtp;
    if (slot_pre || slot_prea) pre_load = ld_tppd;
  end

  wire act_ready;
  wire col_ready;
  wire mwr_ready;
  wire act_drained;
  wire col_drained;
  wire mwr_drained;
  wire pre_drained;

  mdc_timing_cnt #(
      .CNT_W(CNT_W)
  ) u_act_cnt (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_value(act_load),
      .ready     (act_ready),
      .drained   (act_drained)
  );

  mdc_timing_cnt #(
      .CNT_W(CNT_W)
  ) u_col_cnt (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_value(col_load),
      .ready     (col_ready),
      .drained   (col_drained)
  );

  mdc_timing_cnt #(
      .CNT_W(CNT_W)
  ) u_mwr_cnt (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_value(mwr_load),
      .ready     (mwr_ready),
      .drained   (mwr_drained)
  );

  mdc_timing_cnt #(
      .CNT_W(CNT_W)
  ) u_pre_cnt (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_value(pre_load),
      .ready     (pre_ready),
      .drained   (pre_drained)
  );

  assign bank_drained = act_drained && col_drained && mwr_drained && pre_drained;

  // ==========================================================================
  // Registered terms
  // ==========================================================================

  reg tm_act_q;
  reg tm_rd_q;
  reg tm_wr_q;
  reg tm_mwr_q;
  reg tm_pre_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tm_act_q <= 1'b1;
      tm_rd_q  <= 1'b1;
      tm_wr_q  <= 1'b1;
      tm_mwr_q <= 1'b1;
      tm_pre_q <= 1'b1;
    end else begin
      tm_act_q <= base_ready && act_ready;
      tm_rd_q  <= base_ready && col_ready && rd_group_ready;
      tm_wr_q  <= base_ready && col_ready && wr_group_ready;
      tm_mwr_q <= base_ready && col_ready && wr_group_ready && mwr_ready;
      tm_pre_q <= base_ready && pre_ready;
    end
  end

  // ==========================================================================
  // Slot masks
  // ==========================================================================

  wire act_mask = (slot_act && same_bank && tm_long[TM_TRC]) ||
                  (slot_act && !same_bank && tm_long[TM_TRRD]) ||
                  (slot_pre && same_bank && tm_long[TM_TRPPB]) ||
                  (slot_prea && tm_long[TM_TRPAB]) ||
                  (slot_rda && same_bank && tm_long[TM_TRDAACT]) ||
                  (slot_wra && same_bank && tm_long[TM_TWRAACT]) ||
                  (slot_refpb && in_pair && tm_long[TM_TRFCPB]) ||
                  (slot_refpb && !in_pair && tm_long[TM_FAR_ACT]);
  wire col_mask = slot_act && same_bank && tm_long[TM_TRCD];
  wire mwr_mask = slot_wr && same_bank && tm_long[TM_TCCDMW];
  wire pre_mask = (slot_act && same_bank && tm_long[TM_TRAS]) ||
                  (slot_rd && same_bank && tm_long[TM_TRTP]) ||
                  (slot_rda && same_bank && tm_long[TM_TRDAACT]) ||
                  (slot_wr && same_bank && tm_long[TM_TWTP]) ||
                  (slot_wra && same_bank && tm_long[TM_TWRAACT]) ||
                  ((slot_pre || slot_prea) && tm_long[TM_TPPD]);

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign tm_act_ok = tm_act_q && faw_ok && !base_mask && !act_mask;
  assign tm_rd_ok  = tm_rd_q && !base_mask && !col_mask && !rd_group_mask;
  assign tm_wr_ok  = tm_wr_q && !base_mask && !col_mask && !wr_group_mask;
  assign tm_mwr_ok = tm_mwr_q && !base_mask && !col_mask && !wr_group_mask && !mwr_mask;
  assign tm_pre_ok = tm_pre_q && !base_mask && !pre_mask;

endmodule
