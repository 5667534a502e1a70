// ============================================================================
// timing_formal_since.sv : cycles since the last earlier command
// ============================================================================

module timing_formal_since #(
    parameter CNT_W = 3
) (
    input  wire           clk,
    input  wire           rst_n,
    input  wire           event_in,
    output wire [CNT_W:0] gap
);

  localparam [CNT_W-1:0] DIST_MAX = {CNT_W{1'b1}};
  localparam [CNT_W-1:0] DIST_ONE = {{(CNT_W - 1) {1'b0}}, 1'b1};

  // Saturates at the largest field value, which every spacing then meets
  reg [CNT_W-1:0] dist_q;

  assign gap = event_in ? {1'b0, DIST_ONE} : {1'b0, dist_q} + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dist_q <= DIST_MAX;
    end else if (event_in) begin
      dist_q <= DIST_ONE;
    end else if (dist_q != DIST_MAX) begin
      dist_q <= dist_q + DIST_ONE;
    end
  end

endmodule
