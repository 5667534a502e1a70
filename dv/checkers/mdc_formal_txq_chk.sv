// ============================================================================
// mdc_formal_txq_chk.sv : queue keeps every chunk once and in address order
// ============================================================================

module mdc_formal_txq_chk #(
    parameter int DEPTH  = 48,
    parameter int IDX_W  = 6,
    parameter int SETTLE = 2
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 ins_valid,
    input logic                 ins_write,
    input logic [          1:0] ins_port,
    input logic [          6:0] ins_bslot,
    input logic [          3:0] ins_bank,
    input logic [         15:0] ins_row,
    input logic [          5:0] ins_col,
    input logic                 slot_valid,
    input logic [          4:0] slot_op,
    input logic [    IDX_W-1:0] slot_qidx,
    input logic                 slot_maint,
    input logic [    DEPTH-1:0] txq_ready,
    input logic [    DEPTH-1:0] txq_write,
    input logic [  DEPTH*4-1:0] txq_bank,
    input logic [ DEPTH*16-1:0] txq_row,
    input logic [  DEPTH*6-1:0] txq_col,
    input logic [  DEPTH*2-1:0] txq_port,
    input logic [  DEPTH*7-1:0] txq_bslot
);

  `include "mdc_defs.vh"

  // A chunk is named by port, direction and buffer slot, which are unique
  // among the chunks of one channel
  typedef struct packed {
    logic [1:0]  port;
    logic        write;
    logic [6:0]  bslot;
    logic [25:0] addr;
  } chunk_t;

  localparam int RECS = 2 * DEPTH;

  chunk_t rec_chunk[RECS];
  logic   rec_valid[RECS];
  int     rec_seq  [RECS];
  int     rec_age  [RECS];
  int     arrivals;

  function automatic chunk_t entry(input int e);
    entry.port  = txq_port[e*2+:2];
    entry.write = txq_write[e];
    entry.bslot = txq_bslot[e*7+:7];
    entry.addr  = {txq_bank[e*4+:4], txq_row[e*16+:16], txq_col[e*6+:6]};
  endfunction

  function automatic bit same_name(input chunk_t a, input chunk_t b);
    return {a.port, a.write, a.bslot} == {b.port, b.write, b.bslot};
  endfunction

  // ==========================================================================
  // Departures, arrivals and presence
  // ==========================================================================

  wire    depart = slot_valid && !slot_maint &&
                   ((slot_op == MDC_OP_RD) || (slot_op == MDC_OP_WR) || (slot_op == MDC_OP_MWR));
  chunk_t depart_chunk;
  int     depart_index;
  int     free_index;
  int     queued;
  logic   depart_passes;
  logic   missing;

  always_comb begin
    depart_chunk  = entry(int'(slot_qidx));
    depart_index  = -1;
    free_index    = -1;
    queued        = 0;
    for (int i = 0; i < RECS; i++) begin
      if (rec_valid[i] && same_name(rec_chunk[i], depart_chunk)) depart_index = i;
      if (!rec_valid[i] && free_index < 0) free_index = i;
      if (rec_valid[i]) queued++;
    end

    depart_passes = 1'b0;
    if (depart_index >= 0) begin
      for (int i = 0; i < RECS; i++) begin
        if (rec_valid[i] && (rec_seq[i] < rec_seq[depart_index]) &&
            (rec_chunk[i].addr == rec_chunk[depart_index].addr) &&
            (rec_chunk[i].write || rec_chunk[depart_index].write))
          depart_passes = 1'b1;
      end
    end

    // Every settled chunk sits in a ready entry
    missing = 1'b0;
    for (int i = 0; i < RECS; i++) begin
      logic found;
      found = 1'b0;
      for (int e = 0; e < DEPTH; e++) begin
        if (txq_ready[e] && (entry(e) == rec_chunk[i])) found = 1'b1;
      end
      if (rec_valid[i] && (rec_age[i] >= SETTLE) && !found) missing = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < RECS; i++) rec_valid[i] <= 1'b0;
      arrivals <= 0;
    end else begin
      for (int i = 0; i < RECS; i++) rec_age[i] <= rec_age[i] + 1;
      if (depart && depart_index >= 0) rec_valid[depart_index] <= 1'b0;
      if (ins_valid && free_index >= 0) begin
        rec_valid[free_index] <= 1'b1;
        rec_chunk[free_index] <= '{ins_port, ins_write, ins_bslot, {ins_bank, ins_row, ins_col}};
        rec_seq[free_index]   <= arrivals;
        rec_age[free_index]   <= 0;
      end
      arrivals <= arrivals + 1;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // A chunk leaves once
  a_depart_once :
  assert property (@(posedge clk) disable iff (!rst_n) depart |-> depart_index >= 0)
  else $error("column command for entry %0d, which holds no queued chunk", slot_qidx);

  // Two accesses to one address, one of them a write, leave in arrival order
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) depart |-> !depart_passes)
  else $error("entry %0d leaves ahead of an older access to its address", slot_qidx);

  // No chunk is lost
  a_room :
  assert property (@(posedge clk) disable iff (!rst_n) ins_valid |-> free_index >= 0)
  else $error("more chunks queued than the checker holds");

  a_present :
  assert property (@(posedge clk) disable iff (!rst_n) !missing)
  else $error("a queued chunk is in no ready entry %0d cycles after arrival", SETTLE);

  // No chunk is held twice
  a_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
      $countones(txq_ready) <= queued)
  else $error("more ready entries than queued chunks");

endmodule

bind mdc_txq mdc_formal_txq_chk #(
    .DEPTH(DEPTH),
    .IDX_W(IDX_W)
) u_formal_txq_chk (.*);
