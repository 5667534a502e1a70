// ============================================================================
// formal_reset.sv : reset in the first cycle of a proof
// ============================================================================

module formal_reset (
    input  wire clk,
    output wire rst_n
);

  // The harness alone starts from an initial value
  /* verilator lint_off PROCASSINIT */
  reg rst_n_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  assign rst_n = rst_n_q;

  always @(posedge clk) begin
    rst_n_q <= 1'b1;
  end

endmodule
