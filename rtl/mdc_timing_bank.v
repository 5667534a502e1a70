// ============================================================================
// mdc_timing_bank.v : per-bank counters and legality of one bank
// ============================================================================

module mdc_timing_bank #(
    parameter CNT_W = 12,
    parameter BANK  = 0
) (
    clk,
    rst_n,
    tm_load,
    tm_long,
    tm_bank16_q,
    tm_refpb_faw_q,
    tm_pd_q,
    tm_sr_q,
    tm_faw_push_q,
    tm_faw_hold_q,
    slot_cmd,
    slot_bank_hot,
    slot_mrr,
    base_ready,
    rd_group_ready,
    wr_group_ready,
    tm_act_ok,
    tm_rd_ok,
    tm_wr_ok,
    tm_mwr_ok,
    tm_pre_ok,
    pre_ready,
    tm_drained_q
);

  `include "mdc_defs.vh"
  `include "mdc_timing.vh"

  localparam NUM_PAIRS = MDC_NUM_BANKS / 2;
  localparam PAIR_LOW = BANK % NUM_PAIRS;
  localparam BANKS_PER_GROUP = MDC_NUM_BANKS / MDC_NUM_BGS;
  localparam LOAD_W = TM_NUM_LOADS * CNT_W;
  localparam GROUP_LOW = (BANK / BANKS_PER_GROUP) * BANKS_PER_GROUP;
  localparam [CNT_W-1:0] CNT_ZERO = {CNT_W{1'b0}};

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;

  // Only the bank entries of the table are read here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LOAD_W-1:0] tm_load;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [TM_NUM_LOADS-1:0] tm_long;
  input wire tm_bank16_q;
  input wire tm_refpb_faw_q;
  input wire tm_pd_q;
  input wire tm_sr_q;
  input wire tm_faw_push_q;
  input wire tm_faw_hold_q;

  // Slot command classes and bank, one-hot from the slot register
  input wire [SC_SLOT_NUM-1:0] slot_cmd;
  input wire [MDC_NUM_BANKS-1:0] slot_bank_hot;
  input wire slot_mrr;

  // Channel and bank-group lookahead flags, the read spacing included in
  // rd_group_ready
  input wire base_ready;
  input wire rd_group_ready;
  input wire wr_group_ready;

  output wire tm_act_ok;
  output wire tm_rd_ok;
  output wire tm_wr_ok;
  output wire tm_mwr_ok;
  output wire tm_pre_ok;
  output wire pre_ready;
  output reg tm_drained_q;

  // ==========================================================================
  // Table entries and slot decode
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

  wire base_mask;

  // Only the classes and the mask of the bank commands are used here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SC_NUM-1:0] slot_class;
  wire any_mask;
  wire mrd_mask;
  wire pd_mask;
  wire sr_mask;
  /* verilator lint_on UNUSEDSIGNAL */

  mdc_timing_slot u_slot (
      .slot_cmd      (slot_cmd),
      .tm_refpb_faw_q(tm_refpb_faw_q),
      .slot_class    (slot_class)
  );

  mdc_timing_mask u_mask (
      .slot_class(slot_class),
      .tm_long   (tm_long),
      .tm_pd_q   (tm_pd_q),
      .tm_sr_q   (tm_sr_q),
      .any_mask  (any_mask),
      .mrd_mask  (mrd_mask),
      .pd_mask   (pd_mask),
      .sr_mask   (sr_mask),
      .base_mask (base_mask)
  );

  wire same_bank = slot_bank_hot[BANK];
  wire same_group = !tm_bank16_q && (|slot_bank_hot[GROUP_LOW+:BANKS_PER_GROUP]);
  wire in_pair = slot_bank_hot[PAIR_LOW] || slot_bank_hot[PAIR_LOW+NUM_PAIRS];
  wire faw_ok = slot_class[SC_PUSH] ? tm_faw_push_q : tm_faw_hold_q;

  // ==========================================================================
  // Counters
  // ==========================================================================

  reg [CNT_W-1:0] act_load;
  reg [CNT_W-1:0] pre_load;
  wire [CNT_W-1:0] col_load = (slot_class[SC_ACT] && same_bank) ? ld_trcd : CNT_ZERO;
  wire [CNT_W-1:0] mwr_load = (slot_class[SC_WR] && same_bank) ? ld_tccdmw : CNT_ZERO;

  always @(*) begin
    act_load = CNT_ZERO;
    if (slot_class[SC_ACT]) act_load = same_bank ? ld_trc : ld_trrd;
    if (slot_class[SC_PRE] && same_bank) act_load = ld_trppb;
    if (slot_class[SC_PREA]) act_load = ld_trpab;
    if (slot_class[SC_RDA] && same_bank) act_load = ld_trdaact;
    if (slot_class[SC_WRA] && same_bank) act_load = ld_twraact;
    if (slot_class[SC_REFPB]) act_load = in_pair ? ld_trfcpb : ld_far_act;
  end

  always @(*) begin
    pre_load = CNT_ZERO;
    if (slot_class[SC_ACT] && same_bank) pre_load = ld_tras;
    if (slot_class[SC_RD] && same_bank) pre_load = slot_class[SC_RDA] ? ld_rda_pre : ld_trtp;
    if (slot_class[SC_WR] && same_bank) pre_load = slot_class[SC_WRA] ? ld_wra_pre : ld_twtp;
    if (slot_class[SC_PRE] || slot_class[SC_PREA]) pre_load = ld_tppd;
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
      tm_rd_q <= 1'b1;
      tm_wr_q <= 1'b1;
      tm_mwr_q <= 1'b1;
      tm_pre_q <= 1'b1;
      tm_drained_q <= 1'b1;
    end else begin
      tm_act_q <= base_ready && act_ready;
      tm_rd_q <= base_ready && col_ready && rd_group_ready;
      tm_wr_q <= base_ready && col_ready && wr_group_ready;
      tm_mwr_q <= base_ready && col_ready && wr_group_ready && mwr_ready;
      tm_pre_q <= base_ready && pre_ready;
      tm_drained_q <= act_drained && col_drained && mwr_drained && pre_drained;
    end
  end

  // ==========================================================================
  // Slot masks
  // ==========================================================================

  wire act_mask = (slot_class[SC_ACT] && same_bank && tm_long[TM_TRC]) ||
                  (slot_class[SC_ACT] && !same_bank && tm_long[TM_TRRD]) ||
                  (slot_class[SC_PRE] && same_bank && tm_long[TM_TRPPB]) ||
                  (slot_class[SC_PREA] && tm_long[TM_TRPAB]) ||
                  (slot_class[SC_RDA] && same_bank && tm_long[TM_TRDAACT]) ||
                  (slot_class[SC_WRA] && same_bank && tm_long[TM_TWRAACT]) ||
                  (slot_class[SC_REFPB] && in_pair && tm_long[TM_TRFCPB]) ||
                  (slot_class[SC_REFPB] && !in_pair && tm_long[TM_FAR_ACT]);
  wire col_mask = slot_class[SC_ACT] && same_bank && tm_long[TM_TRCD];
  wire rd_group_mask = (slot_class[SC_WR] && same_group && tm_long[TM_TWTRL]) ||
                       (slot_class[SC_WR] && !same_group && tm_long[TM_TWTRS]);

  // The read spacing is two cycles or more, so an RD or MRR in the slot
  // always holds the next RD, and tCCD needs no term of its own here
  wire read_mask = slot_class[SC_RD] || slot_mrr;
  wire wr_group_mask = (slot_class[SC_WR] && same_group && tm_long[TM_TCCDL]) ||
                       (slot_class[SC_WR] && !same_group && tm_long[TM_TCCDS]) ||
                       (slot_class[SC_RD] && tm_long[TM_TRTW]);
  wire mwr_mask = slot_class[SC_WR] && same_bank && tm_long[TM_TCCDMW];
  wire pre_mask = (slot_class[SC_ACT] && same_bank && tm_long[TM_TRAS]) ||
                  (slot_class[SC_RD] && same_bank && tm_long[TM_TRTP]) ||
                  (slot_class[SC_RDA] && same_bank && tm_long[TM_TRDAACT]) ||
                  (slot_class[SC_WR] && same_bank && tm_long[TM_TWTP]) ||
                  (slot_class[SC_WRA] && same_bank && tm_long[TM_TWRAACT]) ||
                  ((slot_class[SC_PRE] || slot_class[SC_PREA]) && tm_long[TM_TPPD]);

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign tm_act_ok = tm_act_q && faw_ok && !base_mask && !act_mask;
  assign tm_rd_ok  = tm_rd_q && !base_mask && !col_mask && !rd_group_mask && !read_mask;
  assign tm_wr_ok  = tm_wr_q && !base_mask && !col_mask && !wr_group_mask;
  assign tm_mwr_ok = tm_mwr_q && !base_mask && !col_mask && !wr_group_mask && !mwr_mask;
  assign tm_pre_ok = tm_pre_q && !base_mask && !pre_mask;

endmodule
