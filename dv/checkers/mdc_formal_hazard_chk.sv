// ============================================================================
// mdc_formal_hazard_chk.sv : hazard tracker order and completeness
// ============================================================================

module mdc_formal_hazard_chk #(
    parameter int SETTLE = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [  3:0] fe_rd_valid,
    input logic [  3:0] fe_rd_ready,
    input logic [ 27:0] fe_rd_bslot,
    input logic [ 15:0] fe_rd_bank,
    input logic [ 63:0] fe_rd_row,
    input logic [ 23:0] fe_rd_col,
    input logic [  3:0] fe_wr_valid,
    input logic [  3:0] fe_wr_ready,
    input logic [ 27:0] fe_wr_bslot,
    input logic [ 15:0] fe_wr_bank,
    input logic [ 63:0] fe_wr_row,
    input logic [ 23:0] fe_wr_col,
    input logic [  3:0] hz_rd_valid,
    input logic [ 27:0] hz_rd_bslot,
    input logic [  3:0] hz_wr_valid,
    input logic [ 27:0] hz_wr_bslot,
    input logic [  3:0] arb_rd_take,
    input logic [  3:0] arb_wr_take
);

  // Sources are port p reads (2p) and writes (2p+1). Each chunk waits in a
  // record from its front-end handshake until the arbiter takes it.
  localparam int SRCS = 8;
  localparam int RECS = 256;

  logic        rec_valid[RECS];
  logic [2:0]  rec_src  [RECS];
  logic [6:0]  rec_bslot[RECS];
  logic [25:0] rec_addr [RECS];
  int          rec_seq  [RECS];
  int          arrivals;

  logic [SRCS-1:0] accept;
  logic [SRCS-1:0] taken;
  logic [SRCS-1:0] offered;
  logic [6:0]      offered_bslot[SRCS];
  logic [6:0]      accept_bslot [SRCS];
  logic [25:0]     accept_addr  [SRCS];

  always_comb begin
    for (int p = 0; p < 4; p++) begin
      accept[2*p]          = fe_rd_valid[p] && fe_rd_ready[p];
      accept[2*p+1]        = fe_wr_valid[p] && fe_wr_ready[p];
      taken[2*p]           = arb_rd_take[p];
      taken[2*p+1]         = arb_wr_take[p];
      offered[2*p]         = hz_rd_valid[p];
      offered[2*p+1]       = hz_wr_valid[p];
      offered_bslot[2*p]   = hz_rd_bslot[p*7+:7];
      offered_bslot[2*p+1] = hz_wr_bslot[p*7+:7];
      accept_bslot[2*p]    = fe_rd_bslot[p*7+:7];
      accept_bslot[2*p+1]  = fe_wr_bslot[p*7+:7];
      accept_addr[2*p]     = {fe_rd_bank[p*4+:4], fe_rd_row[p*16+:16], fe_rd_col[p*6+:6]};
      accept_addr[2*p+1]   = {fe_wr_bank[p*4+:4], fe_wr_row[p*16+:16], fe_wr_col[p*6+:6]};
    end
  end

  // ==========================================================================
  // Oldest chunk per source and the writes ahead of it
  // ==========================================================================

  int   oldest [SRCS];
  logic blocked[SRCS];
  int   free_index[SRCS];

  always_comb begin
    for (int s = 0; s < SRCS; s++) begin
      oldest[s]     = -1;
      blocked[s]    = 1'b0;
      free_index[s] = -1;
    end
    for (int i = 0; i < RECS; i++) begin
      if (rec_valid[i] && (oldest[rec_src[i]] < 0 || rec_seq[i] < rec_seq[oldest[rec_src[i]]]))
        oldest[rec_src[i]] = i;
    end
    for (int s = 0; s < SRCS; s++) begin
      for (int i = s * (RECS / SRCS); i < (s + 1) * (RECS / SRCS); i++) begin
        if (!rec_valid[i] && free_index[s] < 0) free_index[s] = i;
      end
      if (oldest[s] >= 0) begin
        for (int i = 0; i < RECS; i++) begin
          if (rec_valid[i] && rec_src[i][0] && (rec_seq[i] < rec_seq[oldest[s]]) &&
              (rec_addr[i] == rec_addr[oldest[s]]))
            blocked[s] = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Records
  // ==========================================================================

  int wait_cycles[SRCS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < RECS; i++) rec_valid[i] <= 1'b0;
      for (int s = 0; s < SRCS; s++) wait_cycles[s] <= 0;
      arrivals <= 0;
    end else begin
      for (int s = 0; s < SRCS; s++) begin
        if (taken[s] && oldest[s] >= 0) rec_valid[oldest[s]] <= 1'b0;
        if (accept[s] && free_index[s] >= 0) begin
          rec_valid[free_index[s]] <= 1'b1;
          rec_src[free_index[s]]   <= 3'(s);
          rec_bslot[free_index[s]] <= accept_bslot[s];
          rec_addr[free_index[s]]  <= accept_addr[s];
          rec_seq[free_index[s]]   <= arrivals;
        end
        wait_cycles[s] <= (oldest[s] >= 0 && !blocked[s] && !offered[s]) ? wait_cycles[s] + 1 : 0;
      end
      arrivals <= arrivals + 1;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  generate
    for (genvar s = 0; s < SRCS; s++) begin : g_source
      a_room :
      assert property (@(posedge clk) disable iff (!rst_n) accept[s] |-> free_index[s] >= 0)
      else $error("source %0d: more chunks waiting than the checker holds", s);

      // Taken once and in order for the port and direction
      a_port_order :
      assert property (@(posedge clk) disable iff (!rst_n)
          taken[s] |-> oldest[s] >= 0 && offered_bslot[s] == rec_bslot[oldest[s]])
      else $error("source %0d: head taken out of order or twice", s);

      // Never ahead of an earlier pending write to the same chunk
      a_address_order :
      assert property (@(posedge clk) disable iff (!rst_n) taken[s] |-> !blocked[s])
      else $error("source %0d: chunk taken ahead of a pending write to its address", s);

      // No chunk is lost
      a_offered :
      assert property (@(posedge clk) disable iff (!rst_n) wait_cycles[s] < SETTLE)
      else $error("source %0d: oldest chunk not offered for %0d cycles", s, SETTLE);
    end
  endgenerate

endmodule

bind mdc_hazard mdc_formal_hazard_chk u_formal_hazard_chk (.*);
