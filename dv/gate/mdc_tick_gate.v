// ============================================================================
// mdc_tick_gate.v : parameter shell around the mdc_tick netlist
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
    output wire              tick
);

  // ==========================================================================
  // Netlist of the instance's parameter set
  // ==========================================================================
  // The netlist carries no parameters and is named by the values it was
  // synthesized with, so an instance with any other values stops the run.
  generate
    if (TICK_W == 12 && FRAC_W == 32) begin : g_netlist
      mdc_tick_netlist_TICK_W_12_FRAC_W_32 u_netlist (
          .clk        (clk),
          .rst_n      (rst_n),
          .active_tick(active_tick),
          .target_tick(target_tick),
          .active_swap(active_swap),
          .clkm_ack_q (clkm_ack_q),
          .tick       (tick)
      );
    end else begin : g_no_netlist
      initial begin
        $display("FAIL no mdc_tick netlist has TICK_W %0d, FRAC_W %0d", TICK_W, FRAC_W);
        $fatal(1);
      end
    end
  endgenerate

endmodule
