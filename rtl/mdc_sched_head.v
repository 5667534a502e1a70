// ============================================================================
// mdc_sched_head.v : registered bank heads between the two stages
// ============================================================================

module mdc_sched_head #(
    parameter IDX_W = 6
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Candidates from the first stage
    // ------------------------------------------------------------------------
    input wire [        15:0] s1_valid_b,
    input wire [16*IDX_W-1:0] s1_idx_b,
    input wire [        15:0] s1_hit_b,
    input wire [        15:0] s1_bopen_b,
    input wire [        15:0] s1_ap_b,
    input wire [        15:0] s1_write_b,
    input wire [        15:0] s1_masked_b,
    input wire [        15:0] s1_starve_b,
    input wire [        15:0] s1_urg_b,
    input wire [        15:0] s1_rd_eff_b,
    input wire [        15:0] s1_wr_eff_b,
    input wire [        15:0] s1_depblk_b,
    input wire [   16*16-1:0] s1_age_b,
    input wire [    16*3-1:0] s1_rank_b,
    input wire                dir_write_next,

    // ------------------------------------------------------------------------
    // Second-stage pick
    // ------------------------------------------------------------------------
    input wire [15:0] s2_grant_head,
    input wire [15:0] s2_rowchg,

    // ------------------------------------------------------------------------
    // Heads
    // ------------------------------------------------------------------------
    output wire [        15:0] head_usable,
    output wire [16*IDX_W-1:0] head_idx,
    output wire [    16*5-1:0] head_op,
    output reg  [        15:0] head_ap_h,
    output reg  [        15:0] head_starve_h,
    output reg  [        15:0] head_urg_h,
    output reg  [        15:0] head_rd_eff_h,
    output reg  [        15:0] head_wr_eff_h,
    output reg  [        15:0] head_depblk_h,
    output wire [   16*16-1:0] head_older,
    output wire [   16*16-1:0] head_before,
    output wire [        15:0] head_cls_starve,
    output wire [        15:0] head_cls_urgent,
    output wire [        15:0] head_cls_col,
    output wire [        15:0] head_cls_row_cur,
    output wire [        15:0] head_cls_row_other,

    // ------------------------------------------------------------------------
    // Direction of the oldest starved head
    // ------------------------------------------------------------------------
    output reg                 head_first_rd,
    output reg                 head_first_wr,
    output wire [        15:0] head_colblk
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mdc_defs.vh"
  `include "mdc_sched.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [1:0] HOLD_CYCLES = 2'd2;


  reg [            15:0] head_valid_h;
  reg [            15:0] head_wait_h;
  reg [            15:0] head_write_h;
  reg [       IDX_W-1:0] head_idx_h    [0:15];
  reg [            15:0] head_hit_h;
  reg [            15:0] head_bopen_h;
  reg [            15:0] head_age_h    [0:15];
  reg                    head_masked_h [0:15];
  reg [             1:0] head_hold_h   [0:15];
  reg [            15:0] head_older_h  [0:15];
  reg [SCHED_RANK_W-1:0] head_rank_h   [0:15];
  reg [           119:0] head_before_h;

  // ==========================================================================
  // Head per bank
  // ==========================================================================

  // After a command that changes a bank's row state, the first stage still
  // works from a queue that predates it for three more cycles. Those loads
  // are dropped. The picked head itself moves on to its next command, which
  // is known exactly, and waits one cycle for the bank table.
  genvar b;
  genvar c;
  generate
    for (b = 0; b < MDC_NUM_BANKS; b = b + 1) begin : g_head
      wire picked = s2_grant_head[b];
      wire closed = s2_rowchg[b];
      // The command is kept as its row-hit and open-bank bits, so that a
      // load from the first stage needs no opcode encoder in front of the flop.
      wire [4:0] col_op = !head_write_h[b] ? MDC_OP_RD : (head_masked_h[b] ? MDC_OP_MWR : MDC_OP_WR);
      wire [4:0] row_op = head_bopen_h[b] ? MDC_OP_PRE : MDC_OP_ACT;
      wire [4:0] op = head_hit_h[b] ? col_op : row_op;
      wire refill = (head_hold_h[b] == 2'd0);

      // Next state if the head is picked
      wire valid_picked = head_valid_h[b] && !head_hit_h[b];
      wire hit_picked = head_hit_h[b] || !head_bopen_h[b];
      wire bopen_picked = head_bopen_h[b] && head_hit_h[b];
      wire wait_picked = !head_hit_h[b];
      wire fields_picked = head_hit_h[b] && refill;

      // Next state if it is not picked
      wire valid_kept = refill ? s1_valid_b[b] : head_valid_h[b];
      wire hit_kept = refill ? s1_hit_b[b] : head_hit_h[b];
      wire bopen_kept = refill ? s1_bopen_b[b] : head_bopen_h[b];
      wire valid_idle = closed ? 1'b0 : valid_kept;
      wire hit_idle = closed ? head_hit_h[b] : hit_kept;
      wire bopen_idle = closed ? head_bopen_h[b] : bopen_kept;
      wire [1:0] hold_idle = refill ? 2'd0 : head_hold_h[b] - 1'b1;

      // The grant and the row change select in the last gate
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          head_valid_h[b] <= 1'b0;
          head_wait_h[b]  <= 1'b0;
          head_hold_h[b]  <= 2'd0;
          head_hit_h[b]   <= 1'b0;
          head_bopen_h[b] <= 1'b0;
        end else begin
          head_valid_h[b] <= picked ? valid_picked : valid_idle;
          head_wait_h[b]  <= picked && wait_picked;
          head_hold_h[b]  <= closed ? HOLD_CYCLES : hold_idle;
          head_hit_h[b]   <= picked ? hit_picked : hit_idle;
          head_bopen_h[b] <= picked ? bopen_picked : bopen_idle;
        end
      end

      // The fields load whenever the head will not keep its entry. A picked
      // or closed head is invalid next cycle, so only a picked ACT or PRE,
      // which moves on with its entry, holds them. That keeps the late row
      // change term off the enable of every field flop.
      wire fields_load = picked ? fields_picked : refill;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          head_idx_h[b] <= {IDX_W{1'b0}};
          head_ap_h[b] <= 1'b0;
          head_write_h[b] <= 1'b0;
          head_masked_h[b] <= 1'b0;
          head_starve_h[b] <= 1'b0;
          head_urg_h[b] <= 1'b0;
          head_rd_eff_h[b] <= 1'b0;
          head_wr_eff_h[b] <= 1'b0;
          head_depblk_h[b] <= 1'b0;
          head_age_h[b] <= 16'd0;
        end else if (fields_load) begin
          head_idx_h[b] <= s1_idx_b[b*IDX_W+:IDX_W];
          head_ap_h[b] <= s1_ap_b[b];
          head_write_h[b] <= s1_write_b[b];
          head_masked_h[b] <= s1_masked_b[b];
          head_starve_h[b] <= s1_starve_b[b];
          head_urg_h[b] <= s1_urg_b[b];
          head_rd_eff_h[b] <= s1_rd_eff_b[b];
          head_wr_eff_h[b] <= s1_wr_eff_b[b];
          head_depblk_h[b] <= s1_depblk_b[b];
          head_age_h[b] <= s1_age_b[b*16+:16];
        end
      end

      assign head_usable[b] = head_valid_h[b] && !head_wait_h[b];
      assign head_idx[b*IDX_W+:IDX_W] = head_idx_h[b];
      assign head_op[b*5+:5] = op;
      assign head_older[b*16+:16] = head_older_h[b];
    end
  endgenerate

  // ==========================================================================
  // Age order among heads
  // ==========================================================================

  // Built from the previous cycle's heads. It is always a strict order over
  // the sixteen banks, so the second stage finds exactly one oldest head.
  wire [15:0] older_next[0:15];

  generate
    for (b = 0; b < MDC_NUM_BANKS; b = b + 1) begin : g_order
      for (c = 0; c < MDC_NUM_BANKS; c = c + 1) begin : g_other
        if (b == c) begin : g_self
          assign older_next[b][c] = 1'b1;
        end else begin : g_pair
          assign older_next[b][c] = (head_age_h[b] > head_age_h[c]) ||
              ((head_age_h[b] == head_age_h[c]) && (b < c));
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) head_older_h[b][c] <= (b <= c);
          else head_older_h[b][c] <= older_next[b][c];
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Oldest starved head
  // ==========================================================================

  // The head of a bank with a starved entry is its oldest starved entry, so
  // the oldest starved head is the oldest starved entry of the channel, and
  // its direction holds the batch and bars the column commands of the other
  // direction (Interface Specification, section 11.3). The starved bit is
  // taken whether or not the head is valid. A head that is invalid after a
  // row change keeps the fields it loaded last through its hold and its
  // refill cycle, so the flags do not let the other direction in while a
  // maintenance command closes the bank of the oldest starved entry. After
  // its own column command a head can name the entry for one more cycle,
  // which only holds the other direction a cycle longer. Both flags are
  // flops, formed from the heads and the age order of this cycle, so the
  // pick and the batch read them from registers.
  wire [15:0] starved_head;
  wire [15:0] starved_first;

  generate
    for (b = 0; b < MDC_NUM_BANKS; b = b + 1) begin : g_starved
      wire [15:0] older_starved;
      assign starved_head[b] = head_starve_h[b];
      for (c = 0; c < MDC_NUM_BANKS; c = c + 1) begin : g_other
        if (b == c) begin : g_self
          assign older_starved[c] = 1'b0;
        end else begin : g_pair
          assign older_starved[c] = starved_head[c] && older_next[c][b];
        end
      end
      assign starved_first[b] = starved_head[b] && !(|older_starved);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_first_rd <= 1'b0;
      head_first_wr <= 1'b0;
    end else begin
      head_first_rd <= |(starved_first & ~head_write_h);
      head_first_wr <= |(starved_first & head_write_h);
    end
  end

  // Column block of each head for the second stage: its dependency bit, or
  // the bar of the oldest starved entry on the other direction. It is formed
  // here from flops, so the second stage's readiness keeps its shape and
  // takes one block bit per head as before.
  assign head_colblk = head_depblk_h | ({16{head_first_wr}} & ~head_write_h) |
      ({16{head_first_rd}} & head_write_h);

  // ==========================================================================
  // Pick order for the next cycle
  // ==========================================================================

  // The class of every head and its order against every other head are set
  // up one cycle ahead, from the state the head will hold, so that the second
  // stage only gates them with legality. A head that is picked or closed in
  // this cycle is not usable in the next one, so its rank there does not
  // matter, and the late pick is kept out of the order.
  wire [SCHED_RANK_W-1:0] rank_next[0:15];

  generate
    for (b = 0; b < MDC_NUM_BANKS; b = b + 1) begin : g_rank
      wire refill = (head_hold_h[b] == 2'd0);
      wire cur = dir_write_next ? head_wr_eff_h[b] : head_rd_eff_h[b];

      assign rank_next[b] = refill ? s1_rank_b[b*SCHED_RANK_W+:SCHED_RANK_W] : sched_rank(
          head_starve_h[b], head_urg_h[b], head_hit_h[b], cur
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) head_rank_h[b] <= RANK_NONE;
        else head_rank_h[b] <= rank_next[b];
      end

      assign head_cls_starve[b] = (head_rank_h[b] == RANK_STARVE);
      assign head_cls_urgent[b] = (head_rank_h[b] == RANK_URGENT);
      assign head_cls_col[b] = (head_rank_h[b] == RANK_COL);
      assign head_cls_row_cur[b] = (head_rank_h[b] == RANK_ROW_CUR);
      assign head_cls_row_other[b] = (head_rank_h[b] == RANK_ROW_OTHER);
    end

    // Only the upper half is stored, because the order is strict
    for (b = 0; b < MDC_NUM_BANKS; b = b + 1) begin : g_before
      for (c = 0; c < MDC_NUM_BANKS; c = c + 1) begin : g_other
        localparam UPPER = 15 * b - (b * (b - 1)) / 2 + c - b - 1;
        localparam LOWER = 15 * c - (c * (c - 1)) / 2 + b - c - 1;
        if (b < c) begin : g_upper
          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) head_before_h[UPPER] <= 1'b1;
            else
              head_before_h[UPPER] <= (rank_next[b] > rank_next[c]) ||
                  ((rank_next[b] == rank_next[c]) && older_next[b][c]);
          end
          assign head_before[b*16+c] = head_before_h[UPPER];
        end else if (b == c) begin : g_self
          assign head_before[b*16+c] = 1'b0;
        end else begin : g_lower
          assign head_before[b*16+c] = !head_before_h[LOWER];
        end
      end
    end
  endgenerate

endmodule
