// ============================================================================
// mdc_sched_s1.v : scheduler first stage, per-bank head selection
// ============================================================================

module mdc_sched_s1 #(
    parameter DEPTH = 48,
    parameter IDX_W = 6
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Policy
    // ------------------------------------------------------------------------
    input wire       dir_write,
    input wire       dir_write_next,
    input wire [1:0] cfg_page,

    // ------------------------------------------------------------------------
    // Slot broadcast
    // ------------------------------------------------------------------------
    input wire             slot_col,
    input wire [IDX_W-1:0] slot_qidx,

    // ------------------------------------------------------------------------
    // Queue entries
    // ------------------------------------------------------------------------
    input wire [      DEPTH-1:0] txq_ready,
    input wire [      DEPTH-1:0] txq_write,
    input wire [      DEPTH-1:0] txq_masked,
    input wire [      DEPTH-1:0] txq_hit,
    input wire [      DEPTH-1:0] txq_bopen,
    input wire [      DEPTH-1:0] txq_depblk,
    input wire [      DEPTH-1:0] txq_rd_eff,
    input wire [      DEPTH-1:0] txq_wr_eff,
    input wire [      DEPTH-1:0] txq_starve_eff,
    input wire [      DEPTH-1:0] txq_urg_eff,
    input wire [      DEPTH-1:0] txq_mate,
    input wire [    DEPTH*4-1:0] txq_bank,
    input wire [   DEPTH*16-1:0] txq_age,
    input wire [DEPTH*DEPTH-1:0] txq_older,

    // ------------------------------------------------------------------------
    // Candidate head per bank
    // ------------------------------------------------------------------------
    output wire [        15:0] s1_valid_b,
    output wire [16*IDX_W-1:0] s1_idx_b,
    output wire [        15:0] s1_hit_b,
    output wire [        15:0] s1_bopen_b,
    output wire [        15:0] s1_ap_b,
    output wire [        15:0] s1_write_b,
    output wire [        15:0] s1_masked_b,
    output wire [        15:0] s1_starve_b,
    output wire [        15:0] s1_urg_b,
    output wire [        15:0] s1_rd_eff_b,
    output wire [        15:0] s1_wr_eff_b,
    output wire [        15:0] s1_depblk_b,
    output wire [   16*16-1:0] s1_age_b,
    output wire [    16*3-1:0] s1_rank_b,

    // ------------------------------------------------------------------------
    // Per-bank summary
    // ------------------------------------------------------------------------
    output reg [15:0] s1_hitsum_a
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mdc_defs.vh"
  `include "mdc_regmap.vh"
  `include "mdc_sched.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NUM_LEVELS = 5;
  localparam LVL_STARVE = 4;
  localparam LVL_URGENT = 3;
  localparam LVL_CUR_HIT = 2;
  localparam LVL_CUR = 1;
  localparam LVL_OTHER = 0;

  // ==========================================================================
  // Column in the slot register
  // ==========================================================================

  wire [DEPTH-1:0] slot_entry;

  genvar e;
  genvar b;
  generate
    for (e = 0; e < DEPTH; e = e + 1) begin : g_slot
      localparam [31:0] ENTRY_WORD = e;
      assign slot_entry[e] = slot_col && (slot_qidx == ENTRY_WORD[IDX_W-1:0]);
    end
  endgenerate

  // ==========================================================================
  // Bank membership
  // ==========================================================================

  wire [DEPTH-1:0] in_bank[0:15];

  generate
    for (b = 0; b < MDC_NUM_BANKS; b = b + 1) begin : g_member
      localparam [3:0] BANK_ID = b;
      for (e = 0; e < DEPTH; e = e + 1) begin : g_entry
        assign in_bank[b][e] = (txq_bank[e*4+:4] == BANK_ID);
      end
    end
  endgenerate

  // ==========================================================================
  // Stage A: entry levels and per-bank best level
  // ==========================================================================

  wire [DEPTH-1:0] live = txq_ready & ~slot_entry;
  wire [DEPTH-1:0] cur = dir_write ? txq_wr_eff : txq_rd_eff;
  wire [DEPTH-1:0] col_ready = txq_hit & ~txq_depblk;
  wire [DEPTH-1:0] level[0:NUM_LEVELS-1];

  assign level[LVL_STARVE] = live & txq_starve_eff;
  assign level[LVL_URGENT] = live & txq_urg_eff;
  assign level[LVL_CUR_HIT] = live & cur & col_ready;
  assign level[LVL_CUR] = live & cur;
  assign level[LVL_OTHER] = live;

  wire                  adaptive_page = (cfg_page == PAGE_ADAPTIVE);
  wire                  closed_page = (cfg_page == PAGE_CLOSED);

  reg  [     DEPTH-1:0] s1_live_a;
  reg  [NUM_LEVELS-1:0] s1_level_a                                  [0:DEPTH-1];
  reg  [NUM_LEVELS-1:0] s1_best_a                                   [     0:15];
  reg  [     DEPTH-1:0] s1_hit_a;
  reg  [     DEPTH-1:0] s1_bopen_a;
  reg  [     DEPTH-1:0] s1_ap_a;

  generate
    for (e = 0; e < DEPTH; e = e + 1) begin : g_entry_a
      wire [NUM_LEVELS-1:0] entry_levels = {
        level[4][e], level[3][e], level[2][e], level[1][e], level[0][e]
      };
      // Keep only the highest level of the entry
      wire [NUM_LEVELS-1:0] entry_top = entry_levels & ~{1'b0, entry_levels[NUM_LEVELS-1:1] |
          {entry_levels[NUM_LEVELS-1:2], 1'b0} | {entry_levels[NUM_LEVELS-1:3], 2'b0} |
          {entry_levels[NUM_LEVELS-1], 3'b0}};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          s1_live_a[e] <= 1'b0;
          s1_level_a[e] <= {NUM_LEVELS{1'b0}};
          s1_hit_a[e] <= 1'b0;
          s1_bopen_a[e] <= 1'b0;
          s1_ap_a[e] <= 1'b0;
        end else begin
          s1_live_a[e] <= live[e];
          s1_level_a[e] <= entry_top;
          s1_hit_a[e] <= txq_hit[e];
          s1_bopen_a[e] <= txq_bopen[e];
          s1_ap_a[e] <= closed_page || (adaptive_page && !txq_mate[e]);
        end
      end
    end

    for (b = 0; b < MDC_NUM_BANKS; b = b + 1) begin : g_bank_a
      wire [NUM_LEVELS-1:0] any_level = {
        |(level[4] & in_bank[b]),
        |(level[3] & in_bank[b]),
        |(level[2] & in_bank[b]),
        |(level[1] & in_bank[b]),
        |(level[0] & in_bank[b])
      };
      reg [NUM_LEVELS-1:0] best;
      integer l;
      always @(*) begin
        best = {NUM_LEVELS{1'b0}};
        for (l = 0; l < NUM_LEVELS; l = l + 1) begin
          if (any_level[l]) best = {{(NUM_LEVELS - 1) {1'b0}}, 1'b1} << l;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          s1_best_a[b]   <= {NUM_LEVELS{1'b0}};
          s1_hitsum_a[b] <= 1'b0;
        end else begin
          s1_best_a[b]   <= best;
          s1_hitsum_a[b] <= |(level[LVL_CUR_HIT] & in_bank[b]);
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Stage B: oldest candidate of each bank
  // ==========================================================================

  // The entry in the slot register now is dropped here, because its column
  // command left after stage A looked at the queue.
  wire [DEPTH-1:0] cand;
  wire [DEPTH-1:0] win;

  generate
    for (e = 0; e < DEPTH; e = e + 1) begin : g_entry_b
      wire [3:0] entry_bank = txq_bank[e*4+:4];
      assign cand[e] = s1_live_a[e] && !slot_entry[e] && |(s1_level_a[e] & s1_best_a[entry_bank]);
      assign win[e]  = cand[e] && &(~cand | txq_older[e*DEPTH+:DEPTH]);
    end
  endgenerate

  // ==========================================================================
  // Class of every entry as a head of the next cycle
  // ==========================================================================

  // The class is formed per entry ahead of the bank select, so that the
  // heads get it with no logic behind the select.
  wire [DEPTH*SCHED_RANK_W-1:0] entry_rank;

  generate
    for (e = 0; e < DEPTH; e = e + 1) begin : g_entry_rank
      wire cur_next = dir_write_next ? txq_wr_eff[e] : txq_rd_eff[e];
      assign entry_rank[e*SCHED_RANK_W+:SCHED_RANK_W] = sched_rank(
          txq_starve_eff[e], txq_urg_eff[e], s1_hit_a[e], cur_next
      );
    end
  endgenerate

  // ==========================================================================
  // Head select per bank
  // ==========================================================================

  generate
    for (b = 0; b < MDC_NUM_BANKS; b = b + 1) begin : g_bank_b
      wire [DEPTH-1:0] pick = win & in_bank[b];

      mdc_sched_s1_bank #(
          .DEPTH(DEPTH),
          .IDX_W(IDX_W)
      ) u_bank (
          .pick          (pick),
          .entry_hit     (s1_hit_a),
          .entry_bopen   (s1_bopen_a),
          .entry_ap      (s1_ap_a),
          .entry_rank    (entry_rank),
          .txq_write     (txq_write),
          .txq_masked    (txq_masked),
          .txq_starve_eff(txq_starve_eff),
          .txq_urg_eff   (txq_urg_eff),
          .txq_rd_eff    (txq_rd_eff),
          .txq_wr_eff    (txq_wr_eff),
          .txq_depblk    (txq_depblk),
          .txq_age       (txq_age),
          .s1_valid_b    (s1_valid_b[b]),
          .s1_idx_b      (s1_idx_b[b*IDX_W+:IDX_W]),
          .s1_hit_b      (s1_hit_b[b]),
          .s1_bopen_b    (s1_bopen_b[b]),
          .s1_ap_b       (s1_ap_b[b]),
          .s1_write_b    (s1_write_b[b]),
          .s1_masked_b   (s1_masked_b[b]),
          .s1_starve_b   (s1_starve_b[b]),
          .s1_urg_b      (s1_urg_b[b]),
          .s1_rd_eff_b   (s1_rd_eff_b[b]),
          .s1_wr_eff_b   (s1_wr_eff_b[b]),
          .s1_depblk_b   (s1_depblk_b[b]),
          .s1_age_b      (s1_age_b[b*16+:16]),
          .s1_rank_b     (s1_rank_b[b*SCHED_RANK_W+:SCHED_RANK_W])
      );
    end
  endgenerate

endmodule
