// ============================================================================
// mdc_rd_return_chk.sv : read return ordering and queue checks
// ============================================================================

module mdc_rd_return_chk #(
    parameter int TXNS  = 32,
    parameter int TXN_W = 5
) (
    input logic             clk,
    input logic             rst_n,
    input logic             do_ins,
    input logic [TXN_W-1:0] txn_cand,
    input logic [ TXNS-1:0] tx_valid,
    input logic [ TXNS-1:0] tx_started,
    input logic [ TXNS-1:0] tx_first_arrived,
    input logic [ TXNS-1:0] tx_dep_valid,
    input logic [ TXNS-1:0] tx_split_done,
    input logic             pick_load,
    input logic [TXN_W-1:0] pick_idx,
    input logic [TXN_W-1:0] nxt_txn,
    input logic             act_valid,
    input logic             act_load,
    input logic             act_finish,
    input logic [TXN_W-1:0] act_txn,
    input logic             emit,
    input logic             act_illegal,
    input logic             loc_wait,
    input logic             s2_valid,
    input logic [      2:0] out_count,
    input logic             s_rvalid,
    input logic             s_rready,
    input logic             s_rlast,
    input logic [      5:0] s_rid
);

  localparam int OUT_DEPTH = 4;

  // --------------------------------------------------------------------------
  // Transaction table
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n) do_ins |-> !tx_valid[txn_cand])
  else $fatal(1, "read transaction written over a live entry");

  assert property (@(posedge clk) disable iff (!rst_n)
      pick_load |-> tx_valid[pick_idx] && !tx_started[pick_idx] && tx_first_arrived[pick_idx])
  else $fatal(1, "read transaction picked before it was ready");

  assert property (@(posedge clk) disable iff (!rst_n)
      act_load |=> act_valid && tx_valid[act_txn] && tx_started[act_txn])
  else $fatal(1, "streaming transaction not in the table");

  // A streaming transaction has no older one of its ID left
  assert property (@(posedge clk) disable iff (!rst_n) act_valid |-> !tx_dep_valid[act_txn])
  else $fatal(1, "transaction streams ahead of an older one of its ID");

  // --------------------------------------------------------------------------
  // Beat fetch and output queue
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n) emit |-> act_valid && !loc_wait)
  else $fatal(1, "beat fetched without a located chunk");

  assert property (@(posedge clk) disable iff (!rst_n) act_finish |-> emit)
  else $fatal(1, "transaction finished without its last beat");

  assert property (@(posedge clk) disable iff (!rst_n)
      out_count == OUT_DEPTH[2:0] |-> !s2_valid || (s_rvalid && s_rready))
  else $fatal(1, "R output queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) out_count <= OUT_DEPTH[2:0])
  else $fatal(1, "R output queue count out of range");

  assert property (@(posedge clk) disable iff (!rst_n) s_rvalid |-> out_count != 3'd0)
  else $fatal(1, "R valid from an empty queue");

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------
  // A read that is still being split starts to stream. The splitter stays
  // ahead of the stream, so a wait for the next chunk's link is not covered.
  cover property (@(posedge clk) disable iff (!rst_n) act_load && !tx_split_done[nxt_txn]);
  cover property (@(posedge clk) disable iff (!rst_n) emit && act_illegal);
  cover property (@(posedge clk) disable iff (!rst_n) act_finish && act_load);
  cover property (@(posedge clk) disable iff (!rst_n) out_count == OUT_DEPTH[2:0]);
  cover property (@(posedge clk) disable iff (!rst_n) s_rvalid && s_rready && s_rlast && s_rid != 6'd0);

endmodule

bind mdc_rd_return mdc_rd_return_chk #(
    .TXNS (TXNS),
    .TXN_W(TXN_W)
) u_rd_return_chk (.*);
