// ============================================================================
// mdc_sched_s1_bank.v : first-stage field select for one bank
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
    // Entry fields
    // ------------------------------------------------------------------------
    input wire [ DEPTH*5-1:0] entry_op,
    input wire [   DEPTH-1:0] entry_ap,
    input wire [   DEPTH-1:0] txq_write,
    input wire [   DEPTH-1:0] txq_masked,
    input wire [   DEPTH-1:0] txq_starve_eff,
    input wire [   DEPTH-1:0] txq_urg_eff,
    input wire [   DEPTH-1:0] txq_rd_eff,
    input wire [   DEPTH-1:0] txq_wr_eff,
    input wire [   DEPTH-1:0] txq_depblk,
    input wire [DEPTH*16-1:0] txq_row,
    input wire [ DEPTH*6-1:0] txq_col,
    input wire [ DEPTH*2-1:0] txq_port,
    input wire [ DEPTH*7-1:0] txq_bslot,
    input wire [DEPTH*16-1:0] txq_age,

    // ------------------------------------------------------------------------
    // Candidate head
    // ------------------------------------------------------------------------
    output wire             s1_valid_b,
    output wire [IDX_W-1:0] s1_idx_b,
    output wire [      4:0] s1_op_b,
    output wire             s1_ap_b,
    output wire [     15:0] s1_row_b,
    output wire [      5:0] s1_col_b,
    output wire [      1:0] s1_port_b,
    output wire [      6:0] s1_bslot_b,
    output wire             s1_write_b,
    output wire             s1_masked_b,
    output wire             s1_starve_b,
    output wire             s1_urg_b,
    output wire             s1_rd_eff_b,
    output wire             s1_wr_eff_b,
    output wire             s1_depblk_b,
    output wire [     15:0] s1_age_b
);

  localparam OP_W = 5;
  localparam ROW_W = 16;
  localparam COL_W = 6;
  localparam PORT_W = 2;
  localparam BSLOT_W = 7;
  localparam AGE_W = 16;

  // ==========================================================================
  // Field bits gathered across entries
  // ==========================================================================

  // Each output bit is the OR of one bit column under the one-hot pick. The
  // columns are reduced as wide ORs rather than as a chain over the entries,
  // so synthesis sees balanced trees.
  wire [DEPTH-1:0] idx_bits  [  0:IDX_W-1];
  wire [DEPTH-1:0] op_bits   [   0:OP_W-1];
  wire [DEPTH-1:0] row_bits  [  0:ROW_W-1];
  wire [DEPTH-1:0] col_bits  [  0:COL_W-1];
  wire [DEPTH-1:0] port_bits [ 0:PORT_W-1];
  wire [DEPTH-1:0] bslot_bits[0:BSLOT_W-1];
  wire [DEPTH-1:0] age_bits  [  0:AGE_W-1];

  genvar e;
  genvar i;
  generate
    for (e = 0; e < DEPTH; e = e + 1) begin : g_entry
      localparam [31:0] ENTRY_WORD = e;
      for (i = 0; i < IDX_W; i = i + 1) begin : g_idx
        assign idx_bits[i][e] = ENTRY_WORD[i];
      end
      for (i = 0; i < OP_W; i = i + 1) begin : g_op
        assign op_bits[i][e] = entry_op[e*OP_W+i];
      end
      for (i = 0; i < ROW_W; i = i + 1) begin : g_row
        assign row_bits[i][e] = txq_row[e*ROW_W+i];
      end
      for (i = 0; i < COL_W; i = i + 1) begin : g_col
        assign col_bits[i][e] = txq_col[e*COL_W+i];
      end
      for (i = 0; i < PORT_W; i = i + 1) begin : g_port
        assign port_bits[i][e] = txq_port[e*PORT_W+i];
      end
      for (i = 0; i < BSLOT_W; i = i + 1) begin : g_bslot
        assign bslot_bits[i][e] = txq_bslot[e*BSLOT_W+i];
      end
      for (i = 0; i < AGE_W; i = i + 1) begin : g_age
        assign age_bits[i][e] = txq_age[e*AGE_W+i];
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
    for (i = 0; i < OP_W; i = i + 1) begin : g_op_out
      assign s1_op_b[i] = |(pick & op_bits[i]);
    end
    for (i = 0; i < ROW_W; i = i + 1) begin : g_row_out
      assign s1_row_b[i] = |(pick & row_bits[i]);
    end
    for (i = 0; i < COL_W; i = i + 1) begin : g_col_out
      assign s1_col_b[i] = |(pick & col_bits[i]);
    end
    for (i = 0; i < PORT_W; i = i + 1) begin : g_port_out
      assign s1_port_b[i] = |(pick & port_bits[i]);
    end
    for (i = 0; i < BSLOT_W; i = i + 1) begin : g_bslot_out
      assign s1_bslot_b[i] = |(pick & bslot_bits[i]);
    end
    for (i = 0; i < AGE_W; i = i + 1) begin : g_age_out
      assign s1_age_b[i] = |(pick & age_bits[i]);
    end
  endgenerate

  assign s1_valid_b  = |pick;
  assign s1_ap_b     = |(pick & entry_ap);
  assign s1_write_b  = |(pick & txq_write);
  assign s1_masked_b = |(pick & txq_masked);
  assign s1_starve_b = |(pick & txq_starve_eff);
  assign s1_urg_b    = |(pick & txq_urg_eff);
  assign s1_rd_eff_b = |(pick & txq_rd_eff);
  assign s1_wr_eff_b = |(pick & txq_wr_eff);
  assign s1_depblk_b = |(pick & txq_depblk);

endmodule
