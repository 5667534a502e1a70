// ============================================================================
// mdc_txq_chk.sv : transaction queue assertions
// ============================================================================

module mdc_txq_chk #(
    parameter DEPTH = 48,
    parameter IDX_W = 6
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   urgent_active,
    input logic                   ins_valid,
    input logic                   ins_write,
    input logic [            1:0] ins_port,
    input logic                   txq_acc_rd,
    input logic                   txq_acc_urg,
    input logic                   txq_acc_wr,
    input logic                   slot_valid,
    input logic [            4:0] slot_op,
    input logic [      IDX_W-1:0] slot_qidx,
    input logic                   slot_maint,
    input logic [           15:0] sched_bank_open,
    input logic [          255:0] sched_bank_row,
    input logic [      DEPTH-1:0] txq_valid_q,
    input logic [      DEPTH-1:0] txq_write_q,
    input logic [      DEPTH-1:0] txq_hit_q,
    input logic [      DEPTH-1:0] txq_bopen_q,
    input logic [      DEPTH-1:0] txq_alloc_q,
    input logic                   txq_ins_valid_i,
    input logic [    DEPTH*4-1:0] txq_bank,
    input logic [   DEPTH*16-1:0] txq_row,
    input logic [DEPTH*DEPTH-1:0] txq_older,
    input logic [            6:0] txq_count,
    input logic [            6:0] txq_wcount
);

  `include "mdc_defs.vh"

  // ==========================================================================
  // Admission and occupancy
  // ==========================================================================

  wire ins_urgent = !ins_write && (ins_port == 2'd2) && urgent_active;

  a_ins_write_admitted :
  assert property (@(posedge clk) disable iff (!rst_n) ins_valid && ins_write |-> txq_acc_wr)
  else $error("write inserted without txq_acc_wr");

  a_ins_urgent_admitted :
  assert property (@(posedge clk) disable iff (!rst_n) ins_valid && ins_urgent |-> txq_acc_urg)
  else $error("urgent read inserted without txq_acc_urg");

  a_ins_read_admitted :
  assert property (@(posedge clk) disable iff (!rst_n)
      ins_valid && !ins_write && !ins_urgent |-> txq_acc_rd)
  else $error("read inserted without txq_acc_rd");

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) txq_count <= 7'(DEPTH))
  else $error("queue count %0d above depth", txq_count);

  a_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) txq_count == 7'($countones(txq_valid_q)))
  else $error("queue count does not match valid entries");

  a_wcount_matches :
  assert property (@(posedge clk) disable iff (!rst_n) txq_wcount == 7'($countones(
      txq_valid_q & txq_write_q
  )))
  else $error("write count does not match valid write entries");

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) txq_ins_valid_i |-> $onehot(
      txq_alloc_q
  ) && ((txq_alloc_q & txq_valid_q) == '0))
  else $error("insertion without a free entry");

  a_leave_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_valid && !slot_maint && (slot_op inside {MDC_OP_RD, MDC_OP_WR, MDC_OP_MWR})
      |-> txq_valid_q[slot_qidx])
  else $error("column command for an empty entry %0d", slot_qidx);

  // ==========================================================================
  // Entry invariants
  // ==========================================================================

  genvar e;
  genvar f;
  generate
    for (e = 0; e < DEPTH; e = e + 1) begin : g_entry
      wire [3:0] bank = txq_bank[e*4+:4];
      wire expect_hit = sched_bank_open[bank] && (sched_bank_row[bank*16+:16] == txq_row[e*16+:16]);

      a_hit_matches_bank_table :
      assert property (@(posedge clk) disable iff (!rst_n)
          txq_valid_q[e] |-> (txq_hit_q[e] == expect_hit) && (txq_bopen_q[e] == sched_bank_open[bank]))
      else $error("entry %0d hit bit disagrees with the bank table", e);

      for (f = e + 1; f < DEPTH; f = f + 1) begin : g_pair
        a_age_strict :
        assert property (@(posedge clk) disable iff (!rst_n)
            txq_valid_q[e] && txq_valid_q[f] && (txq_bank[e*4+:4] == txq_bank[f*4+:4])
            |-> txq_older[e*DEPTH+f] != txq_older[f*DEPTH+e])
        else $error("entries %0d and %0d have no age order", e, f);
      end
    end
  endgenerate

endmodule

bind mdc_txq mdc_txq_chk #(
    .DEPTH(DEPTH),
    .IDX_W(IDX_W)
) u_txq_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .urgent_active  (urgent_active),
    .ins_valid      (ins_valid),
    .ins_write      (ins_write),
    .ins_port       (ins_port),
    .txq_acc_rd     (txq_acc_rd),
    .txq_acc_urg    (txq_acc_urg),
    .txq_acc_wr     (txq_acc_wr),
    .slot_valid     (slot_valid),
    .slot_op        (slot_op),
    .slot_qidx      (slot_qidx),
    .slot_maint     (slot_maint),
    .sched_bank_open(sched_bank_open),
    .sched_bank_row (sched_bank_row),
    .txq_valid_q    (txq_valid_q),
    .txq_write_q    (txq_write_q),
    .txq_hit_q      (txq_hit_q),
    .txq_bopen_q    (txq_bopen_q),
    .txq_alloc_q    (txq_alloc_q),
    .txq_ins_valid_i(txq_ins_valid_i),
    .txq_bank       (txq_bank),
    .txq_row        (txq_row),
    .txq_older      (txq_older),
    .txq_count      (txq_count),
    .txq_wcount     (txq_wcount)
);
