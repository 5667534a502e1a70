// ============================================================================
// mdc_tick.v : refresh tick from a fractional phase accumulator
// ============================================================================

module mdc_tick #(
    parameter TICK_W = 12,
    parameter FRAC_W = 32
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire [TICK_W-1:0] active_tick,
    input  wire [TICK_W-1:0] target_tick,
    input  wire              active_swap,
    input  wire              clkm_ack_q,
    output reg               tick
);

  // ==========================================================================
  // Reciprocals of the active and target periods
  // ==========================================================================
  // The target reciprocal is ready long before the clock-manager handshake
  // of a switch and is handed to the active side at the swap, so a switch
  // never waits for a divide. The active divider serves the initialization
  // loads only.
  wire [  FRAC_W:0] active_inc;
  wire [TICK_W-1:0] active_rem;
  wire [TICK_W-1:0] active_len;
  wire              active_ready;
  wire [  FRAC_W:0] target_inc;
  wire [TICK_W-1:0] target_rem;
  wire [TICK_W-1:0] target_len;
  wire              target_ready;

  wire [TICK_W-1:0] active_period = (active_tick == {TICK_W{1'b0}}) ? {{(TICK_W - 1) {1'b0}}, 1'b1} : active_tick;
  wire              active_take = active_swap && target_ready && (target_len == active_period);

  mdc_tick_recip #(
      .TICK_W(TICK_W),
      .FRAC_W(FRAC_W)
  ) u_active_recip (
      .clk     (clk),
      .rst_n   (rst_n),
      .period  (active_tick),
      .load    (active_take),
      .load_inc(target_inc),
      .load_rem(target_rem),
      .load_len(target_len),
      .inc     (active_inc),
      .rem     (active_rem),
      .len     (active_len),
      .ready   (active_ready)
  );

  mdc_tick_recip #(
      .TICK_W(TICK_W),
      .FRAC_W(FRAC_W)
  ) u_target_recip (
      .clk     (clk),
      .rst_n   (rst_n),
      .period  (target_tick),
      .load    (1'b0),
      .load_inc({(FRAC_W + 1) {1'b0}}),
      .load_rem({TICK_W{1'b0}}),
      .load_len({TICK_W{1'b0}}),
      .inc     (target_inc),
      .rem     (target_rem),
      .len     (target_len),
      .ready   (target_ready)
  );

  // ==========================================================================
  // Clock at the target period
  // ==========================================================================
  // From the cycle in which the registered clkm_ack is first high until the
  // active copy holds the target, every cycle is counted as a cycle of the
  // target set.
  reg  tick_new_clock_q;
  wire tick_target_clock = clkm_ack_q || tick_new_clock_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_new_clock_q <= 1'b0;
    end else begin
      tick_new_clock_q <= tick_target_clock && !active_swap;
    end
  end

  // ==========================================================================
  // Phase accumulator
  // ==========================================================================
  // Each cycle adds floor(2^FRAC_W / TICK) to the phase and TICK's remainder
  // to an error term, which carries one unit whenever it reaches TICK, so a
  // set counts whole ticks exactly. When the period changes, a nonzero error
  // term is rounded up by one unit, so the tick can only move earlier, by
  // less than 2^-FRAC_W of a tick.
  wire              use_target = tick_target_clock && target_ready;
  wire              weight_ok = use_target || active_ready;

  reg  [FRAC_W-1:0] tick_phase_q;
  reg  [  TICK_W:0] tick_err_q;
  reg  [TICK_W-1:0] tick_len_q;

  // The next state is formed for both sets and the set is chosen last,
  // because the ready compares on the period inputs would otherwise stand
  // in series with the error carry and the phase add.
  wire [FRAC_W-1:0] active_phase_next;
  wire [  TICK_W:0] active_err_next;
  wire              active_whole;
  wire [FRAC_W-1:0] target_phase_next;
  wire [  TICK_W:0] target_err_next;
  wire              target_whole;

  mdc_tick_step #(
      .TICK_W(TICK_W),
      .FRAC_W(FRAC_W)
  ) u_active_step (
      .phase     (tick_phase_q),
      .err       (tick_err_q),
      .len_last  (tick_len_q),
      .inc       (active_inc),
      .rem       (active_rem),
      .len       (active_len),
      .phase_next(active_phase_next),
      .err_next  (active_err_next),
      .whole     (active_whole)
  );

  mdc_tick_step #(
      .TICK_W(TICK_W),
      .FRAC_W(FRAC_W)
  ) u_target_step (
      .phase     (tick_phase_q),
      .err       (tick_err_q),
      .len_last  (tick_len_q),
      .inc       (target_inc),
      .rem       (target_rem),
      .len       (target_len),
      .phase_next(target_phase_next),
      .err_next  (target_err_next),
      .whole     (target_whole)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_phase_q <= {FRAC_W{1'b0}};
      tick_err_q   <= {(TICK_W + 1) {1'b0}};
      tick_len_q   <= {{(TICK_W - 1) {1'b0}}, 1'b1};
      tick         <= 1'b0;
    end else if (weight_ok) begin
      tick_phase_q <= use_target ? target_phase_next : active_phase_next;
      tick_err_q   <= use_target ? target_err_next : active_err_next;
      tick_len_q   <= use_target ? target_len : active_len;
      tick         <= use_target ? target_whole : active_whole;
    end else begin
      tick <= 1'b0;
    end
  end

endmodule
