// ============================================================================
// mdc_formal_rd_return_chk.sv : read return order, completion and progress
// ============================================================================

module mdc_formal_rd_return_chk #(
    parameter int NUM_CH = 2,
    parameter int GAP    = 16
) (
    input logic                clk,
    input logic                rst_n,
    input logic                ins_valid,
    input logic [         5:0] ins_id,
    input logic [         7:0] ins_len,
    input logic                alloc_valid,
    input logic                alloc_last,
    input logic                alloc_illegal,
    input logic                alloc_decerr,
    input logic [  NUM_CH-1:0] rb_wr_valid,
    input logic [         5:0] s_rid,
    input logic [         1:0] s_rresp,
    input logic                s_rlast,
    input logic                s_rvalid,
    input logic                s_rready
);

  // ==========================================================================
  // Reference state
  // ==========================================================================

  // Accepted reads that have not finished, with their arrival order
  localparam int RECS = 64;

  logic       rec_valid[RECS];
  logic [5:0] rec_id   [RECS];
  logic [7:0] rec_len  [RECS];
  int         rec_seq  [RECS];
  int         arrivals;
  int         outstanding;
  int         unsplit;
  int         data_due;
  logic       in_burst;
  logic [5:0] burst_id;
  int         beat;
  int         wait_cycles;

  wire        r_beat = s_rvalid && s_rready;
  wire        quiet = !ins_valid && (unsplit == 0) && (data_due == 0) && s_rready;

  // Oldest read of the R ID, and a free record
  int         oldest;
  int         free_index;
  logic       known;
  logic [7:0] expected_len;

  always_comb begin
    oldest     = -1;
    free_index = -1;
    for (int i = 0; i < RECS; i++) begin
      if (rec_valid[i] && (rec_id[i] == s_rid) && (oldest < 0 || rec_seq[i] < rec_seq[oldest])) oldest = i;
      if (!rec_valid[i] && free_index < 0) free_index = i;
    end
    known        = oldest >= 0;
    expected_len = known ? rec_len[oldest] : 8'd0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < RECS; i++) rec_valid[i] <= 1'b0;
      arrivals    <= 0;
      outstanding <= 0;
      unsplit     <= 0;
      data_due    <= 0;
      in_burst    <= 1'b0;
      burst_id    <= 6'd0;
      beat        <= 0;
      wait_cycles <= 0;
    end else begin
      if (r_beat && s_rlast && known) rec_valid[oldest] <= 1'b0;
      if (ins_valid && free_index >= 0) begin
        rec_valid[free_index] <= 1'b1;
        rec_id[free_index]    <= ins_id;
        rec_len[free_index]   <= ins_len;
        rec_seq[free_index]   <= arrivals;
      end
      arrivals <= arrivals + 1;
      outstanding <= outstanding + int'(ins_valid) - int'(r_beat && s_rlast);
      unsplit <= unsplit + int'(ins_valid) - int'(alloc_valid && alloc_last);
      data_due <= data_due + int'(alloc_valid && !alloc_decerr && !alloc_illegal) -
                  $countones(rb_wr_valid);
      if (r_beat) begin
        in_burst <= !s_rlast;
        burst_id <= s_rid;
        beat     <= s_rlast ? 0 : beat + 1;
      end
      wait_cycles <= (quiet && (outstanding != 0) && !r_beat) ? wait_cycles + 1 : 0;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  a_room :
  assert property (@(posedge clk) disable iff (!rst_n) ins_valid |-> free_index >= 0)
  else $error("more reads outstanding than the checker holds");

  // Exactly once: a burst answers an accepted read of its ID
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) r_beat && !in_burst |-> known)
  else $error("R burst with ID %0d and no outstanding read of that ID", s_rid);

  // Bursts are never interleaved
  a_whole :
  assert property (@(posedge clk) disable iff (!rst_n) r_beat && in_burst |-> s_rid == burst_id)
  else $error("R burst of ID %0d interleaved into ID %0d", s_rid, burst_id);

  // ID order: the burst has the length of the oldest read of its ID
  a_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_beat && known |-> s_rlast == (beat == int'(expected_len)))
  else $error("R burst of ID %0d ends at beat %0d, oldest read has length %0d", s_rid, beat,
              expected_len);

  // A stalled beat is held
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_rvalid && !s_rready |=> s_rvalid && $stable(s_rid) && $stable(s_rresp) && $stable(s_rlast))
  else $error("R beat changed while stalled");

  // Progress: with every chunk in and R open, a beat goes out within GAP cycles
  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n) wait_cycles < GAP)
  else $error("no R beat for %0d cycles with %0d reads outstanding", GAP, outstanding);

endmodule

bind mdc_rd_return mdc_formal_rd_return_chk #(
    .NUM_CH(NUM_CH)
) u_formal_rd_return_chk (.*);
