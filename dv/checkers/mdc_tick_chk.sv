// ============================================================================
// mdc_tick_chk.sv : refresh tick invariants
// ============================================================================

module mdc_tick_chk #(
    parameter int TICK_W = 12,
    parameter int FRAC_W = 32
) (
    input logic              clk,
    input logic              rst_n,
    input logic [TICK_W-1:0] active_tick,
    input logic              tick_target_clock,
    input logic              target_ready,
    input logic              active_ready,
    input logic              weight_ok,
    input logic [  FRAC_W:0] active_inc,
    input logic [TICK_W-1:0] active_rem,
    input logic [TICK_W-1:0] active_len,
    input logic              tick
);

  // ==========================================================================
  // Reciprocal on time
  // ==========================================================================
  // The target reciprocal must be ready by the clock-manager handshake,
  // since the accumulator falls back to the old set otherwise.
  a_target_ready :
  assert property (@(posedge clk) disable iff (!rst_n) tick_target_clock |-> target_ready)
  else $error("clock-manager handshake before the target reciprocal was derived");

  // ==========================================================================
  // Reciprocal value
  // ==========================================================================
  // inc * len + rem is exactly 2^FRAC_W, with rem below len
  a_active_exact :
  assert property (@(posedge clk) disable iff (!rst_n) active_ready |->
      (longint'(active_inc) * longint'(active_len) + longint'(active_rem) == (longint'(1) << FRAC_W)) &&
      (active_rem < active_len) &&
      (active_len == ((active_tick == '0) ? TICK_W'(1) : active_tick)))
  else $error("active reciprocal %0d rem %0d for TICK %0d", active_inc, active_rem, active_tick);

  // ==========================================================================
  // Stopped accumulator
  // ==========================================================================
  a_tick_held :
  assert property (@(posedge clk) disable iff (!rst_n) !weight_ok |=> !tick)
  else $error("tick while the accumulator was stopped");

endmodule

bind mdc_tick mdc_tick_chk #(
    .TICK_W(TICK_W),
    .FRAC_W(FRAC_W)
) u_tick_chk (
    .*
);
