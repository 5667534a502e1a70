// ============================================================================
// mdc_tick_recip.v : tick reciprocal by shift and subtract
// ============================================================================

module mdc_tick_recip #(
    parameter TICK_W = 12,
    parameter FRAC_W = 32
) (
    input  wire            clk,
    input  wire            rst_n,
    input  wire [TICK_W-1:0] period,
    input  wire            load,
    input  wire [  FRAC_W:0] load_inc,
    input  wire [TICK_W-1:0] load_rem,
    input  wire [TICK_W-1:0] load_len,
    output reg  [  FRAC_W:0] inc,
    output reg  [TICK_W-1:0] rem,
    output reg  [TICK_W-1:0] len,
    output wire            ready
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  // The dividend 2^FRAC_W is padded at the top to a whole number of rounds.
  localparam STEPS = 4;
  localparam ROUNDS = (FRAC_W + STEPS) / STEPS;
  localparam QUOT_W = ROUNDS * STEPS;
  localparam LEAD = QUOT_W - 1 - FRAC_W;
  localparam ROUND_W = 4;
  localparam ROUND_LEAD = LEAD / STEPS;
  localparam ROUND_LAST = ROUNDS - 1;
  localparam [TICK_W-1:0] LEN_ONE = {{(TICK_W - 1) {1'b0}}, 1'b1};
  localparam [FRAC_W:0] INC_ONE = {1'b1, {FRAC_W{1'b0}}};

  wire [TICK_W-1:0] period_len = (period == {TICK_W{1'b0}}) ? LEN_ONE : period;

  // ==========================================================================
  // Divider state
  // ==========================================================================
  reg                 div_busy_q;
  reg  [ ROUND_W-1:0] div_round_q;
  reg  [  TICK_W-1:0] div_len_q;
  reg  [  TICK_W-1:0] div_part_q;
  reg  [  QUOT_W-1:0] div_quot_q;

  // Four restoring steps per cycle, each a compare and subtract on
  // TICK_W+1 bits
  reg  [  TICK_W-1:0] part_d;
  reg  [  QUOT_W-1:0] quot_d;
  reg  [    TICK_W:0] part_wide;
  reg                 dividend_bit;
  integer             step;

  always @(*) begin
    part_d = div_part_q;
    quot_d = div_quot_q;
    for (step = 0; step < STEPS; step = step + 1) begin
      dividend_bit = (div_round_q == ROUND_LEAD[ROUND_W-1:0]) && (step == LEAD % STEPS);
      part_wide = {part_d, dividend_bit};
      if (part_wide >= {1'b0, div_len_q}) begin
        part_wide = part_wide - {1'b0, div_len_q};
        quot_d = {quot_d[QUOT_W-2:0], 1'b1};
      end else begin
        quot_d = {quot_d[QUOT_W-2:0], 1'b0};
      end
      part_d = part_wide[TICK_W-1:0];
    end
  end

  // ==========================================================================
  // Start, rounds and result
  // ==========================================================================
  // A new period restarts the divide, even one in progress. A load takes a
  // result already derived for the same period.
  wire div_start = !load && (div_busy_q ? (period_len != div_len_q) : (period_len != len));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_busy_q  <= 1'b0;
      div_round_q <= {ROUND_W{1'b0}};
      div_len_q   <= LEN_ONE;
      div_part_q  <= {TICK_W{1'b0}};
      div_quot_q  <= {QUOT_W{1'b0}};
      inc         <= INC_ONE;
      rem         <= {TICK_W{1'b0}};
      len         <= LEN_ONE;
    end else if (load) begin
      div_busy_q <= 1'b0;
      inc        <= load_inc;
      rem        <= load_rem;
      len        <= load_len;
    end else if (div_start) begin
      div_busy_q  <= 1'b1;
      div_round_q <= {ROUND_W{1'b0}};
      div_len_q   <= period_len;
      div_part_q  <= {TICK_W{1'b0}};
      div_quot_q  <= {QUOT_W{1'b0}};
    end else if (div_busy_q) begin
      div_round_q <= div_round_q + 1'b1;
      div_part_q  <= part_d;
      div_quot_q  <= quot_d;
      if (div_round_q == ROUND_LAST[ROUND_W-1:0]) begin
        div_busy_q <= 1'b0;
        inc        <= quot_d[FRAC_W:0];
        rem        <= part_d;
        len        <= div_len_q;
      end
    end
  end

  assign ready = !div_busy_q && (len == period_len);

endmodule
