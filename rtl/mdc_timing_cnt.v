// ============================================================================
// mdc_timing_cnt.v : spacing down counter with lookahead flags
// ============================================================================

module mdc_timing_cnt #(
    parameter CNT_W = 12
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [CNT_W-1:0] load_value,
    output wire             ready,
    output wire             drained
);

  localparam [CNT_W-1:0] CNT_ZERO = {CNT_W{1'b0}};
  localparam [CNT_W-1:0] CNT_ONE = {{(CNT_W - 1) {1'b0}}, 1'b1};
  localparam [CNT_W-1:0] CNT_TWO = {{(CNT_W - 1) {1'b0}}, 1'b1} << 1;

  reg  [CNT_W-1:0] count_q;
  wire [CNT_W-1:0] count_dec;
  wire [CNT_W-1:0] count_d;

  // Never shorten a running spacing
  assign count_dec = (count_q == CNT_ZERO) ? CNT_ZERO : count_q - CNT_ONE;
  assign count_d   = (load_value > count_dec) ? load_value : count_dec;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= CNT_ZERO;
    end else begin
      count_q <= count_d;
    end
  end

  // Met in the cycle after the next (count_d at most one), and fully expired
  // (count_d zero), formed from the operands of the maximum so that neither
  // flag waits for it
  assign ready   = (count_q <= CNT_TWO) && (load_value <= CNT_ONE);
  assign drained = (count_q <= CNT_ONE) && (load_value == CNT_ZERO);

endmodule
