// ============================================================================
// mdc_sched_s1_bank.v : first-stage head select for one bank
// ============================================================================

module mdc_sched_s1_bank #(
    parameter DEPTH = 48,
    parameter IDX_W = 6
) (
    // ------------------------------------------------------------------------
    // Oldest candidate of the bank, one-hot or empty
    // ------------------------------------------------------------------------
    input wire [DEPTH-1:0] pick,

    // ------------------------------------------------------------------------
    // Entry terms the second stage decides on
    // ------------------------------------------------------------------------
    input wire [   DEPTH-1:0] entry_hit,
    input wire [   DEPTH-1:0] entry_bopen,
    input wire [   DEPTH-1:0] entry_ap,
    input wire [ DEPTH*3-1:0] entry_rank,
    input wire [   DEPTH-1:0] txq_write,
    input wire [   DEPTH-1:0] txq_masked,
    input wire [   DEPTH-1:0] txq_starve_eff,
    input wire [   DEPTH-1:0] txq_urg_eff,
    input wire [   DEPTH-1:0] txq_rd_eff,
    input wire [   DEPTH-1:0] txq_wr_eff,
    input wire [   DEPTH-1:0] txq_depblk,
    input wire [DEPTH*16-1:0] txq_age,

    // ------------------------------------------------------------------------
    // Candidate head
    // ------------------------------------------------------------------------
    output wire             s1_valid_b,
    output wire [IDX_W-1:0] s1_idx_b,
    output wire             s1_hit_b,
    output wire             s1_bopen_b,
    output wire             s1_ap_b,
    output wire             s1_write_b,
    output wire             s1_masked_b,
    output wire             s1_starve_b,
    output wire             s1_urg_b,
    output wire             s1_rd_eff_b,
    output wire             s1_wr_eff_b,
    output wire             s1_depblk_b,
    output wire [     15:0] s1_age_b,
    output wire [      2:0] s1_rank_b
);

  localparam AGE_W = 16;
  localparam RANK_W = 3;

  // ==========================================================================
  // Bit columns across entries
  // ==========================================================================

  // Row, column, port and buffer slot are not selected here. The second stage
  // reads them from the queue once, for the granted head, by its index.
  wire [DEPTH-1:0] idx_bits [ 0:IDX_W-1];
  wire [DEPTH-1:0] age_bits [ 0:AGE_W-1];
  wire [DEPTH-1:0] rank_bits[0:RANK_W-1];

  genvar e;
  genvar i;
  generate
    for (e = 0; e < DEPTH; e = e + 1) begin : g_entry
      localparam [31:0] ENTRY_WORD = e;
      for (i = 0; i < IDX_W; i = i + 1) begin : g_idx
        assign idx_bits[i][e] = ENTRY_WORD[i];
      end
      for (i = 0; i < AGE_W; i = i + 1) begin : g_age
        assign age_bits[i][e] = txq_age[e*AGE_W+i];
      end
      for (i = 0; i < RANK_W; i = i + 1) begin : g_rank
        assign rank_bits[i][e] = entry_rank[e*RANK_W+i];
      end
    end
  endgenerate

  // ==========================================================================
  // One-hot select
  // ==========================================================================

  generate
    for (i = 0; i < IDX_W; i = i + 1) begin : g_idx_out
      assign s1_idx_b[i] = |(pick & idx_bits[i]);
    end
    for (i = 0; i < AGE_W; i = i + 1) begin : g_age_out
      assign s1_age_b[i] = |(pick & age_bits[i]);
    end
    for (i = 0; i < RANK_W; i = i + 1) begin : g_rank_out
      assign s1_rank_b[i] = |(pick & rank_bits[i]);
    end
  endgenerate

  assign s1_valid_b  = |pick;
  assign s1_hit_b    = |(pick & entry_hit);
  assign s1_bopen_b  = |(pick & entry_bopen);
  assign s1_ap_b     = |(pick & entry_ap);
  assign s1_write_b  = |(pick & txq_write);
  assign s1_masked_b = |(pick & txq_masked);
  assign s1_starve_b = |(pick & txq_starve_eff);
  assign s1_urg_b    = |(pick & txq_urg_eff);
  assign s1_rd_eff_b = |(pick & txq_rd_eff);
  assign s1_wr_eff_b = |(pick & txq_wr_eff);
  assign s1_depblk_b = |(pick & txq_depblk);

endmodule
