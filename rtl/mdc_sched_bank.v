// ============================================================================
// mdc_sched_bank.v : open-row table and low-power state
// ============================================================================

module mdc_sched_bank (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Slot broadcast
    // ------------------------------------------------------------------------
    input wire        slot_valid,
    input wire [ 4:0] slot_op,
    input wire [ 3:0] slot_bank,
    input wire [15:0] slot_row,
    input wire        slot_ap,
    input wire        slot_maint,

    // ------------------------------------------------------------------------
    // Bank state
    // ------------------------------------------------------------------------
    output reg  [ 15:0] sched_bank_open,
    output wire [255:0] sched_bank_row,
    output reg          sched_lowpower
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mdc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  reg [15:0] bank_row_q[0:15];

  wire slot_is_act = slot_valid && (slot_op == MDC_OP_ACT);
  wire slot_is_col = slot_valid && !slot_maint &&
      ((slot_op == MDC_OP_RD) || (slot_op == MDC_OP_WR) || (slot_op == MDC_OP_MWR));
  wire slot_bank_close = slot_valid && ((slot_op == MDC_OP_PRE) || (slot_is_col && slot_ap));
  wire slot_all_close = slot_valid &&
      ((slot_op == MDC_OP_PREA) || (slot_op == MDC_OP_REFAB) || (slot_op == MDC_OP_SRE));
  wire slot_pair_close = slot_valid && (slot_op == MDC_OP_REFPB);
  wire slot_lp_enter = slot_valid && ((slot_op == MDC_OP_PDE) || (slot_op == MDC_OP_SRE));
  wire slot_lp_exit = slot_valid && ((slot_op == MDC_OP_PDX) || (slot_op == MDC_OP_SRX));

  // ==========================================================================
  // Open rows
  // ==========================================================================

  genvar b;
  generate
    for (b = 0; b < MDC_NUM_BANKS; b = b + 1) begin : g_bank
      localparam [3:0] BANK_ID = b;
      wire same = (slot_bank == BANK_ID);
      wire pair = (slot_bank[2:0] == BANK_ID[2:0]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sched_bank_open[b] <= 1'b0;
          bank_row_q[b] <= 16'd0;
        end else if (slot_is_act && same) begin
          sched_bank_open[b] <= 1'b1;
          bank_row_q[b] <= slot_row;
        end else if (slot_all_close || (slot_bank_close && same) || (slot_pair_close && pair)) begin
          sched_bank_open[b] <= 1'b0;
        end
      end

      assign sched_bank_row[b*16+:16] = bank_row_q[b];
    end
  endgenerate

  // ==========================================================================
  // Power-down and self-refresh
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sched_lowpower <= 1'b0;
    else if (slot_lp_enter) sched_lowpower <= 1'b1;
    else if (slot_lp_exit) sched_lowpower <= 1'b0;
  end

endmodule
