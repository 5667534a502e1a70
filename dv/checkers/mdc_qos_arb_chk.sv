// ============================================================================
// mdc_qos_arb_chk.sv : QoS arbiter grant and admission checker
// ============================================================================

module mdc_qos_arb_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       urgent_active,
    input wire [3:0] arb_rd_take,
    input wire [3:0] arb_wr_take,
    input wire       ins_valid,
    input wire       ins_write,
    input wire [1:0] ins_port,
    input wire       txq_acc_rd,
    input wire       txq_acc_urg,
    input wire       txq_acc_wr,
    input wire [7:0] candidate,
    input wire [7:0] aged,
    input wire [7:0] urgent,
    input wire [7:0] with_tokens,
    input wire [7:0] grant,
    input wire [7:0] head_valid,
    input wire [127:0] cfg_qos,
    input wire [63:0] token_level
);

  wire urgent_read;
  wire [7:0] tier_aged = candidate & aged;
  wire [7:0] tier_urgent = candidate & urgent;
  wire [7:0] tier_tokens = candidate & with_tokens;

  assign urgent_read = !ins_write && (ins_port == 2'd2) && urgent_active;

  // --------------------------------------------------------------------------
  // One grant, matching the insert
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant) && (ins_valid == (|grant)));

  assert property (@(posedge clk) disable iff (!rst_n)
      {arb_wr_take[3], arb_rd_take[3], arb_wr_take[2], arb_rd_take[2],
       arb_wr_take[1], arb_rd_take[1], arb_wr_take[0], arb_rd_take[0]} == grant);

  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~candidate) == 8'd0);

  // --------------------------------------------------------------------------
  // Admission flags
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n) ins_valid && ins_write |-> txq_acc_wr);

  assert property (@(posedge clk) disable iff (!rst_n) ins_valid && urgent_read |-> txq_acc_urg);

  assert property (@(posedge clk) disable iff (!rst_n)
      ins_valid && !ins_write && !urgent_read |-> txq_acc_rd);

  // --------------------------------------------------------------------------
  // Priority order and work conservation
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n) (|candidate) |-> ins_valid);

  assert property (@(posedge clk) disable iff (!rst_n) (|tier_aged) |-> (|(grant & tier_aged)));

  assert property (@(posedge clk) disable iff (!rst_n)
      !(|tier_aged) && (|tier_urgent) |-> (grant == tier_urgent));

  assert property (@(posedge clk) disable iff (!rst_n)
      !(|tier_aged) && !(|tier_urgent) && (|tier_tokens) |-> (|(grant & tier_tokens)));

  cover property (@(posedge clk) disable iff (!rst_n) |(grant & tier_aged));
  cover property (@(posedge clk) disable iff (!rst_n) |(grant & tier_urgent));
  cover property (@(posedge clk) disable iff (!rst_n) (|grant) && !(|(grant & tier_tokens)));

  // --------------------------------------------------------------------------
  // Regulator credit lost at a full bucket
  // --------------------------------------------------------------------------
  // A bucket at its depth drops the RATE units of the cycle. Each such cycle
  // is counted by what kept the port from a grant, so a share shortfall can
  // be traced to the port's own supply, to admission or to arbitration.
  longint full_cycles[4];
  longint full_no_head[4];
  longint full_not_admitted[4];
  longint full_outranked[4];
  longint grants[4];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < 4; p++) begin
        full_cycles[p]       <= 0;
        full_no_head[p]      <= 0;
        full_not_admitted[p] <= 0;
        full_outranked[p]    <= 0;
        grants[p]            <= 0;
      end
    end else begin
      for (int p = 0; p < 4; p++) begin
        if (|grant[2*p+:2]) grants[p] <= grants[p] + 1;
        if ((cfg_qos[32*p+:8] != 8'd0) && (token_level[16*p+:16] >= {cfg_qos[32*p+8+:8], 8'd0}) &&
            !(|grant[2*p+:2])) begin
          full_cycles[p] <= full_cycles[p] + 1;
          if (!(|head_valid[2*p+:2])) full_no_head[p] <= full_no_head[p] + 1;
          else if (!(|candidate[2*p+:2])) full_not_admitted[p] <= full_not_admitted[p] + 1;
          else full_outranked[p] <= full_outranked[p] + 1;
        end
      end
    end
  end

  string where;
  initial where = $sformatf("%m");

  final begin
    for (int p = 0; p < 4; p++)
      if (full_cycles[p] != 0)
        $display("NOTE qos %s port %0d: %0d grants, bucket full without a grant in %0d cycles (no head %0d, not admitted %0d, outranked %0d)",
                 where, p, grants[p], full_cycles[p], full_no_head[p], full_not_admitted[p], full_outranked[p]);
  end

endmodule

bind mdc_qos_arb mdc_qos_arb_chk u_qos_arb_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .urgent_active(urgent_active),
    .arb_rd_take  (arb_rd_take),
    .arb_wr_take  (arb_wr_take),
    .ins_valid    (ins_valid),
    .ins_write    (ins_write),
    .ins_port     (ins_port),
    .txq_acc_rd   (txq_acc_rd),
    .txq_acc_urg  (txq_acc_urg),
    .txq_acc_wr   (txq_acc_wr),
    .candidate    (qos_candidate),
    .aged         (qos_aged),
    .urgent       (qos_urgent),
    .with_tokens  (qos_with_tokens),
    .grant        (qos_grant),
    .head_valid   (qos_head_valid),
    .cfg_qos      (cfg_qos),
    .token_level  ({g_bucket[3].qos_token_q, g_bucket[2].qos_token_q, g_bucket[1].qos_token_q,
                    g_bucket[0].qos_token_q})
);
