// ============================================================================
// mdc_timing_cnt.v : spacing down counter with expiry flags
// ============================================================================

module mdc_timing_cnt #(
    parameter CNT_W = 12
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [CNT_W-1:0] load_value,
    output reg              expire_q,
    output reg              zero_q
);

  localparam [CNT_W-1:0] CNT_ZERO = {CNT_W{1'b0}};
  localparam [CNT_W-1:0] CNT_ONE = {{(CNT_W - 1) {1'b0}}, 1'b1};

  reg  [CNT_W-1:0] count_q;
  wire [CNT_W-1:0] count_dec;
  wire [CNT_W-1:0] count_d;

  // Never shorten a running spacing
  assign count_dec = (count_q == CNT_ZERO) ? CNT_ZERO : count_q - CNT_ONE;
  assign count_d   = (load_value > count_dec) ? load_value : count_dec;

  // The flag is set when the constraint is met in the cycle after the next
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q  <= CNT_ZERO;
      expire_q <= 1'b1;
      zero_q   <= 1'b1;
    end else begin
      count_q  <= count_d;
      expire_q <= (count_d <= CNT_ONE);
      zero_q   <= (count_d == CNT_ZERO);
    end
  end

endmodule
