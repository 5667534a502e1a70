// ============================================================================
// mdc_sched_bank.v : open-row table and low-power state
// ============================================================================

module mdc_sched_bank (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Slot broadcast
    // ------------------------------------------------------------------------
    input wire [15:0] slot_cmd,
    input wire [15:0] slot_bank_hot,
    input wire [15:0] slot_row,

    // ------------------------------------------------------------------------
    // Bank state
    // ------------------------------------------------------------------------
    output reg  [ 15:0] sched_bank_open,
    output wire [255:0] sched_bank_row,
    output reg          sched_lowpower
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mdc_defs.vh"
  `include "mdc_timing.vh"
  /* verilator lint_on UNUSEDPARAM */

  reg [15:0] bank_row_q[0:15];

  localparam NUM_PAIRS = MDC_NUM_BANKS / 2;

  // Only traffic column commands carry auto-precharge
  wire slot_is_act = slot_cmd[SC_ACT];
  wire slot_bank_close = slot_cmd[SC_PRE] || slot_cmd[SC_RDA] || slot_cmd[SC_WRA];
  wire slot_all_close = slot_cmd[SC_PREA] || slot_cmd[SC_REFAB] || slot_cmd[SC_SRE];
  wire slot_pair_close = slot_cmd[SC_REFPB];
  wire slot_lp_enter = slot_cmd[SC_PDE] || slot_cmd[SC_SRE];
  wire slot_lp_exit = slot_cmd[SC_PDX] || slot_cmd[SC_SRX];

  // ==========================================================================
  // Open rows
  // ==========================================================================

  genvar b;
  generate
    for (b = 0; b < MDC_NUM_BANKS; b = b + 1) begin : g_bank
      wire same = slot_bank_hot[b];
      wire pair = slot_bank_hot[b%NUM_PAIRS] || slot_bank_hot[b%NUM_PAIRS+NUM_PAIRS];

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
