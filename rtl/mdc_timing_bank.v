// ============================================================================
// mdc_timing_bank.v : per-bank counters and legality of one bank
// ============================================================================

module mdc_timing_bank #(
    parameter CNT_W = 12,
    parameter BANK  = 0
) (
    clk,
    rst_n,
    slot_bank_hot,
    group_term,
    group_load,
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
  localparam GROUP_LOAD_W = TG_LD_NUM * CNT_W;
  localparam [CNT_W-1:0] CNT_ZERO = {CNT_W{1'b0}};

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;

  // Only the bank itself and its pair are read from the slot bank
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MDC_NUM_BANKS-1:0] slot_bank_hot;
  /* verilator lint_on UNUSEDSIGNAL */

  // Slot terms and counter loads of the bank group
  input wire [TG_NUM-1:0] group_term;
  input wire [GROUP_LOAD_W-1:0] group_load;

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
  // Slot bank
  // ==========================================================================

  // A bank lies in its own pair, so same_bank implies in_pair
  wire same_bank = slot_bank_hot[BANK];
  wire in_pair = slot_bank_hot[PAIR_LOW] || slot_bank_hot[PAIR_LOW+NUM_PAIRS];

  // ==========================================================================
  // Counters
  // ==========================================================================

  wire [CNT_W-1:0] ld_act_same = group_load[TG_LD_ACT_SAME*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_act_pair = group_load[TG_LD_ACT_PAIR*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_act_far = group_load[TG_LD_ACT_FAR*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_pre_same = group_load[TG_LD_PRE_SAME*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_pre_other = group_load[TG_LD_PRE_OTHER*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_col_same = group_load[TG_LD_COL_SAME*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_mwr_same = group_load[TG_LD_MWR_SAME*CNT_W+:CNT_W];

  wire [CNT_W-1:0] act_pair_load = in_pair ? ld_act_pair : ld_act_far;
  wire [CNT_W-1:0] act_load = same_bank ? ld_act_same : act_pair_load;
  wire [CNT_W-1:0] pre_load = same_bank ? ld_pre_same : ld_pre_other;
  wire [CNT_W-1:0] col_load = same_bank ? ld_col_same : CNT_ZERO;
  wire [CNT_W-1:0] mwr_load = same_bank ? ld_mwr_same : CNT_ZERO;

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
  // Outputs
  // ==========================================================================

  wire act_bank_mask = same_bank ? group_term[TG_ACT_SAME] : group_term[TG_ACT_OTHER];
  wire act_pair_mask = in_pair ? group_term[TG_ACT_PAIR] : group_term[TG_ACT_FAR];
  wire col_mask = same_bank && group_term[TG_COL_SAME];
  wire mwr_mask = same_bank && group_term[TG_MWR_SAME];
  wire pre_mask = same_bank && group_term[TG_PRE_SAME];

  assign tm_act_ok = tm_act_q && group_term[TG_ACT_OK] && !act_bank_mask && !act_pair_mask;
  assign tm_rd_ok  = tm_rd_q && group_term[TG_RD_OK] && !col_mask;
  assign tm_wr_ok  = tm_wr_q && group_term[TG_WR_OK] && !col_mask;
  assign tm_mwr_ok = tm_mwr_q && group_term[TG_WR_OK] && !mwr_mask;
  assign tm_pre_ok = tm_pre_q && group_term[TG_PRE_OK] && !pre_mask;

endmodule
