// ============================================================================
// mdc_port_burst.v : AXI burst legality and beat-walk class
// ============================================================================

module mdc_port_burst #(
    parameter SIZE_MAX = 5
) (
    input  wire [4:0] addr_lo,
    input  wire [7:0] len,
    input  wire [2:0] size,
    input  wire [1:0] burst,
    output reg        illegal,
    output reg        single,
    output reg        fixed,
    output reg  [4:0] wrap_mask,
    output reg  [3:0] chunk_wrap_mask
);

  localparam [1:0] BURST_FIXED = 2'b00;
  localparam [1:0] BURST_WRAP = 2'b10;

  reg [2:0] len_log;
  reg [3:0] cont_log;
  reg [4:0] size_mask;

  // ------------------------------------------------------------------------
  // Legality and wrap container
  // ------------------------------------------------------------------------
  always @(*) begin
    case (len)
      8'd1:    len_log = 3'd1;
      8'd3:    len_log = 3'd2;
      8'd7:    len_log = 3'd3;
      8'd15:   len_log = 3'd4;
      default: len_log = 3'd0;
    endcase
    cont_log  = {1'b0, len_log} + {1'b0, size};
    size_mask = ~(5'h1f << size);

    illegal   = (size > SIZE_MAX[2:0]) || (burst == 2'b11);
    if (burst == BURST_WRAP) begin
      illegal = illegal || (len_log == 3'd0) || ((addr_lo & size_mask) != 5'd0);
    end
    if (burst == BURST_FIXED) begin
      illegal = illegal || (len > 8'd15);
    end

    fixed           = (burst == BURST_FIXED);
    single          = fixed;
    wrap_mask       = 5'h1f;
    chunk_wrap_mask = 4'h0;
    if (burst == BURST_WRAP) begin
      if (cont_log <= 4'd5) begin
        single    = 1'b1;
        wrap_mask = ~(5'h1f << cont_log);
      end else begin
        chunk_wrap_mask = ~(4'hf << (cont_log - 4'd5));
      end
    end
  end

endmodule
