// ============================================================================
// mdc_timing_faw.v : four-activate window of the timing engine
// ============================================================================

module mdc_timing_faw #(
    parameter CNT_W = 12
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [CNT_W-1:0] tfaw_load,
    input  wire             slot_push,
    output reg              tm_faw_push_q,
    output reg              tm_faw_hold_q,
    output reg              tm_drained_q
);

  localparam [CNT_W-1:0] CNT_ZERO = {CNT_W{1'b0}};
  localparam [CNT_W-1:0] CNT_ONE = {{(CNT_W - 1) {1'b0}}, 1'b1};

  // ==========================================================================
  // Window entries
  // ==========================================================================

  // Entry 0 is the most recent activate. Entries shift in issue order, so a
  // swap to a shorter tFAW cannot reorder the window.
  reg  [CNT_W-1:0] tm_faw0_q;
  reg  [CNT_W-1:0] tm_faw1_q;
  reg  [CNT_W-1:0] tm_faw2_q;
  reg  [CNT_W-1:0] tm_faw3_q;
  wire [CNT_W-1:0] faw0_dec = (tm_faw0_q == CNT_ZERO) ? CNT_ZERO : tm_faw0_q - CNT_ONE;
  wire [CNT_W-1:0] faw1_dec = (tm_faw1_q == CNT_ZERO) ? CNT_ZERO : tm_faw1_q - CNT_ONE;
  wire [CNT_W-1:0] faw2_dec = (tm_faw2_q == CNT_ZERO) ? CNT_ZERO : tm_faw2_q - CNT_ONE;
  wire [CNT_W-1:0] faw3_dec = (tm_faw3_q == CNT_ZERO) ? CNT_ZERO : tm_faw3_q - CNT_ONE;
  wire [CNT_W-1:0] faw0_d = slot_push ? tfaw_load : faw0_dec;
  wire [CNT_W-1:0] faw1_d = slot_push ? faw0_dec : faw1_dec;
  wire [CNT_W-1:0] faw2_d = slot_push ? faw1_dec : faw2_dec;
  wire [CNT_W-1:0] faw3_d = slot_push ? faw2_dec : faw3_dec;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tm_faw0_q <= CNT_ZERO;
      tm_faw1_q <= CNT_ZERO;
      tm_faw2_q <= CNT_ZERO;
      tm_faw3_q <= CNT_ZERO;
    end else begin
      tm_faw0_q <= faw0_d;
      tm_faw1_q <= faw1_d;
      tm_faw2_q <= faw2_d;
      tm_faw3_q <= faw3_d;
    end
  end

  // ==========================================================================
  // Registered terms
  // ==========================================================================

  // Two versions of the window term are kept. With an activate in the next
  // slot, the third entry becomes the fourth most recent, otherwise the
  // fourth entry stays it. The slot decode picks one.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tm_faw_push_q <= 1'b1;
      tm_faw_hold_q <= 1'b1;
      tm_drained_q  <= 1'b1;
    end else begin
      tm_faw_push_q <= (faw2_d <= CNT_ONE);
      tm_faw_hold_q <= (faw3_d <= CNT_ONE);
      tm_drained_q  <= (faw0_d == CNT_ZERO) && (faw1_d == CNT_ZERO) &&
                       (faw2_d == CNT_ZERO) && (faw3_d == CNT_ZERO);
    end
  end

endmodule
