// ============================================================================
// mdc_tick_gate.v : parameter shell around the mdc_tick netlist
// ============================================================================
// The netlist carries no parameters, yet mdc_top sets TICK_W on its instance,
// which Icarus and Verilator refuse on a module without it. This shell takes
// the parameters and stops the run unless they equal the module defaults at
// which the netlist was synthesized.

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
    output wire              tick
);

  localparam NETLIST_TICK_W = 12;
  localparam NETLIST_FRAC_W = 32;

  initial begin
    if (TICK_W != NETLIST_TICK_W || FRAC_W != NETLIST_FRAC_W) begin
      $display("FAIL mdc_tick netlist has TICK_W %0d and FRAC_W %0d, the instance sets %0d and %0d",
               NETLIST_TICK_W, NETLIST_FRAC_W, TICK_W, FRAC_W);
      $fatal(1);
    end
  end

  mdc_tick_netlist u_netlist (
      .clk        (clk),
      .rst_n      (rst_n),
      .active_tick(active_tick),
      .target_tick(target_tick),
      .active_swap(active_swap),
      .clkm_ack_q (clkm_ack_q),
      .tick       (tick)
  );

endmodule
