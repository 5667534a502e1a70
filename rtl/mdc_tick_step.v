// ============================================================================
// mdc_tick_step.v : one cycle of the tick accumulator
// ============================================================================

module mdc_tick_step #(
    parameter TICK_W = 12,
    parameter FRAC_W = 32
) (
    input  wire [FRAC_W-1:0] phase,
    input  wire [  TICK_W:0] err,
    input  wire [TICK_W-1:0] len_last,
    input  wire [  FRAC_W:0] inc,
    input  wire [TICK_W-1:0] rem,
    input  wire [TICK_W-1:0] len,
    output wire [FRAC_W-1:0] phase_next,
    output wire [  TICK_W:0] err_next,
    output wire              whole
);

  // ==========================================================================
  // Error term
  // ==========================================================================
  wire            len_same = (len == len_last);
  wire            round_up = !len_same && (err != {(TICK_W + 1) {1'b0}});
  wire [TICK_W:0] err_sum = (len_same ? err : {(TICK_W + 1) {1'b0}}) + {1'b0, rem};
  wire            err_carry = (err_sum >= {1'b0, len});
  wire            carry_in = err_carry || round_up;

  assign err_next = err_carry ? err_sum - {1'b0, len} : err_sum;

  // ==========================================================================
  // Phase, carry selected last
  // ==========================================================================
  // Both sums are formed from registers alone and the carry only picks one,
  // so the error compare does not ripple into the 34-bit add.
  wire [FRAC_W+1:0] sum_plain = {2'b00, phase} + {1'b0, inc};
  wire [FRAC_W+1:0] sum_carry = {2'b00, phase} + {1'b0, inc} + {{(FRAC_W + 1) {1'b0}}, 1'b1};
  wire [FRAC_W+1:0] phase_sum = carry_in ? sum_carry : sum_plain;

  // Two whole ticks in one cycle need TICK 1 and a round-up at a full
  // phase. One tick is given and the phase kept full.
  assign phase_next = phase_sum[FRAC_W+1] ? {FRAC_W{1'b1}} : phase_sum[FRAC_W-1:0];
  assign whole      = phase_sum[FRAC_W+1] || phase_sum[FRAC_W];

endmodule
