// ============================================================================
// formal_first_free.sv : lowest free record of a harness
// ============================================================================

module formal_first_free #(
    parameter NUM   = 8,
    parameter IDX_W = 3
) (
    input  wire [NUM-1:0]   used,
    output reg  [IDX_W-1:0] index,
    output reg              full
);

  integer i;
  always @(*) begin
    index = {IDX_W{1'b0}};
    full  = 1'b1;
    for (i = NUM - 1; i >= 0; i = i - 1) begin
      if (!used[i]) begin
        index = i[IDX_W-1:0];
        full  = 1'b0;
      end
    end
  end

endmodule
