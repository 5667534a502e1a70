// ============================================================================
// mdc_sched_chk.sv : scheduler assertions
// ============================================================================

module mdc_sched_chk #(
    parameter DEPTH = 48,
    parameter IDX_W = 6
) (
    input logic                clk,
    input logic                rst_n,
    input logic                init_done,
    input logic                sched_hold,
    input logic                pif_rd_block,
    input logic                pwr_entry_drop,
    input logic [         3:0] mreq_valid,
    input logic [         3:0] mreq_force,
    input logic [        63:0] mreq_banks,
    input logic [         3:0] mreq_grant,
    input logic                pick_valid,
    input logic [         4:0] pick_op,
    input logic [         3:0] pick_bank,
    input logic [   IDX_W-1:0] pick_qidx,
    input logic                pick_maint,
    input logic [        15:0] sched_bank_open,
    input logic                slot_valid_q,
    input logic                slot_valid,
    input logic [         4:0] slot_op,
    input logic [         3:0] slot_bank,
    input logic                slot_ap,
    input logic                slot_maint,
    input logic [         1:0] slot_mreq,
    input logic [        15:0] slot_cmd,
    input logic [        15:0] slot_bank_hot,
    input logic [        15:0] slot_cmd_pick,
    input logic [        15:0] slot_bank_pick,
    input logic [      4*16-1:0] slot_cmd_group,
    input logic [      4*16-1:0] slot_bank_hot_group,
    input logic                slot_col_s1,
    input logic [   IDX_W-1:0] slot_qidx_s1,
    input logic [   IDX_W-1:0] slot_qidx,
    input logic                slot_valid_txq,
    input logic [         4:0] slot_op_txq,
    input logic [         3:0] slot_bank_txq,
    input logic                slot_ap_txq,
    input logic                slot_maint_txq,
    input logic                slot_valid_req,
    input logic [         4:0] slot_op_req,
    input logic [         3:0] slot_bank_req,
    input logic                slot_ap_req,
    input logic                slot_maint_req,
    input logic [         1:0] slot_mreq_req,
    input logic [       255:0] sched_bank_row,
    input logic [        15:0] s2_grant_head,
    input logic [        15:0] s2_rowchg,
    input logic [        15:0] head_usable,
    input logic [    16*5-1:0] head_op,
    input logic [16*IDX_W-1:0] head_idx,
    input logic [   DEPTH-1:0] txq_ready,
    input logic [   DEPTH-1:0] txq_write,
    input logic [   DEPTH-1:0] txq_starve_eff,
    input logic [   DEPTH-1:0] txq_urg_eff,
    input logic [ DEPTH*4-1:0] txq_bank,
    input logic [DEPTH*16-1:0] txq_row,
    input logic [DEPTH*16-1:0] txq_age
);

  `include "mdc_defs.vh"

  // Row of the picked entry, which the slot reads from the queue
  wire [15:0] pick_row = txq_row[pick_qidx*16+:16];
  wire pick_col = pick_op inside {MDC_OP_RD, MDC_OP_WR, MDC_OP_MWR};
  wire traffic = pick_valid && !pick_maint;
  wire [15:0] forced_banks = ({16{mreq_valid[0] && mreq_force[0]}} & mreq_banks[15:0]) |
      ({16{mreq_valid[1] && mreq_force[1]}} & mreq_banks[31:16]) |
      ({16{mreq_valid[2] && mreq_force[2]}} & mreq_banks[47:32]) |
      ({16{mreq_valid[3] && mreq_force[3]}} & mreq_banks[63:48]);

  // ==========================================================================
  // Pick
  // ==========================================================================

  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({s2_grant_head, mreq_grant}))
  else $error("more than one command picked");

  a_pick_has_source :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid == (|{s2_grant_head, mreq_grant}))
  else $error("pick_valid without a granted source");

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (mreq_grant & ~mreq_valid) == 4'd0)
  else $error("maintenance grant without a request");

  a_traffic_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) traffic |-> init_done && !sched_hold)
  else $error("traffic command before init_done or under sched_hold");

  a_read_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid && (pick_op inside {MDC_OP_RD, MDC_OP_MRR}) |-> !pif_rd_block)
  else $error("read picked under pif_rd_block");

  a_force_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      traffic && (pick_col || (pick_op == MDC_OP_ACT)) |-> !forced_banks[pick_bank])
  else $error("traffic op %0d to bank %0d under a forced request", pick_op, pick_bank);

  a_act_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      traffic && (pick_op == MDC_OP_ACT) |-> !sched_bank_open[pick_bank])
  else $error("ACT to open bank %0d", pick_bank);

  a_col_open_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      traffic && pick_col |-> sched_bank_open[pick_bank] &&
      (sched_bank_row[pick_bank*16+:16] == pick_row))
  else $error("column command to bank %0d off its open row", pick_bank);

  a_pre_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      traffic && (pick_op == MDC_OP_PRE) |-> sched_bank_open[pick_bank])
  else $error("traffic PRE to closed bank %0d", pick_bank);

  // ==========================================================================
  // Oldest starved entry and the direction (Interface Specification, 11.3)
  // ==========================================================================

  // Taken from the queue itself, not from the heads. The oldest starved read
  // and the oldest starved write are found by age. Once one of them has been
  // older than the other by at least STARVE_GAP cycles, and has been that
  // entry for STARVE_SETTLE cycles, which covers the pipeline from the queue
  // to the heads' flags and the ages that a head holds through its own row
  // change, no column command of the other direction may be picked until it
  // has issued.
  localparam int STARVE_GAP = 8;
  localparam int STARVE_SETTLE = 8;
  logic st_rd_any, st_wr_any;
  logic [15:0] st_rd_age, st_wr_age;
  int st_rd_idx, st_wr_idx;

  always_comb begin
    st_rd_any = 1'b0;
    st_wr_any = 1'b0;
    st_rd_age = '0;
    st_wr_age = '0;
    st_rd_idx = -1;
    st_wr_idx = -1;
    for (int e = 0; e < DEPTH; e++) begin
      if (txq_ready[e] && txq_starve_eff[e]) begin
        if (txq_write[e]) begin
          if (!st_wr_any || (txq_age[e*16+:16] > st_wr_age)) begin
            st_wr_any = 1'b1;
            st_wr_age = txq_age[e*16+:16];
            st_wr_idx = e;
          end
        end else if (!st_rd_any || (txq_age[e*16+:16] > st_rd_age)) begin
          st_rd_any = 1'b1;
          st_rd_age = txq_age[e*16+:16];
          st_rd_idx = e;
        end
      end
    end
  end

  wire st_rd_ahead = st_rd_any && (!st_wr_any || (32'(st_rd_age) >= 32'(st_wr_age) + STARVE_GAP));
  wire st_wr_ahead = st_wr_any && (!st_rd_any || (32'(st_wr_age) >= 32'(st_rd_age) + STARVE_GAP));
  int st_rd_run, st_wr_run, st_rd_last, st_wr_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_rd_run  <= 0;
      st_wr_run  <= 0;
      st_rd_last <= -1;
      st_wr_last <= -1;
    end else begin
      st_rd_last <= st_rd_idx;
      st_wr_last <= st_wr_idx;
      st_rd_run  <= !st_rd_ahead ? 0 : (st_rd_idx != st_rd_last) ? 1 :
          (st_rd_run < STARVE_SETTLE) ? st_rd_run + 1 : st_rd_run;
      st_wr_run  <= !st_wr_ahead ? 0 : (st_wr_idx != st_wr_last) ? 1 :
          (st_wr_run < STARVE_SETTLE) ? st_wr_run + 1 : st_wr_run;
    end
  end

  a_starved_read_holds_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      traffic && (pick_op inside {MDC_OP_WR, MDC_OP_MWR}) |-> !(st_rd_ahead && (st_rd_run >= STARVE_SETTLE)))
  else $error("write picked while read entry %0d (age %0d) is the oldest starved entry", st_rd_idx,
              st_rd_age);

  a_starved_write_holds_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      traffic && (pick_op == MDC_OP_RD) |-> !(st_wr_ahead && (st_wr_run >= STARVE_SETTLE)))
  else $error("read picked while write entry %0d (age %0d) is the oldest starved entry", st_wr_idx,
              st_wr_age);

  // ==========================================================================
  // Urgent head (Interface Specification, 11.1)
  // ==========================================================================

  // A bank whose set of urgent entries has stayed the same, and not empty,
  // for URG_SETTLE cycles, with no starved entry and no pick or row change
  // of its own in that time, must have an urgent head, row hit or not. The
  // heads see the queue up to three cycles late and reload two cycles after
  // a row change, and a picked ACT or PRE keeps its entry, which the pick
  // term excludes. Urgency comes and goes with the port's level and moves
  // to the entries that an urgent read depends on, so a change of the set
  // starts the count again.
  localparam int URG_SETTLE = 8;
  logic [DEPTH-1:0] bank_urgent [16];
  logic [15:0] bank_starved;

  always_comb begin
    bank_starved = '0;
    for (int b = 0; b < 16; b++) bank_urgent[b] = '0;
    for (int e = 0; e < DEPTH; e++) begin
      if (txq_ready[e] && txq_urg_eff[e]) bank_urgent[txq_bank[e*4+:4]][e] = 1'b1;
      if (txq_ready[e] && txq_starve_eff[e]) bank_starved[txq_bank[e*4+:4]] = 1'b1;
    end
  end

  genvar u;
  generate
    for (u = 0; u < 16; u = u + 1) begin : g_urgent
      logic [DEPTH-1:0] urgent_last;
      int urgent_run;
      wire settling = (|bank_urgent[u]) && (bank_urgent[u] == urgent_last) &&
          !bank_starved[u] && !s2_grant_head[u] && !s2_rowchg[u];
      wire [IDX_W-1:0] head_entry = head_idx[u*IDX_W+:IDX_W];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          urgent_last <= '0;
          urgent_run  <= 0;
        end else begin
          urgent_last <= bank_urgent[u];
          if (!settling) urgent_run <= 0;
          else if (urgent_run < URG_SETTLE) urgent_run <= urgent_run + 1;
        end
      end

      a_urgent_heads_bank :
      assert property (@(posedge clk) disable iff (!rst_n)
          settling && (urgent_run == URG_SETTLE) && head_usable[u] |-> bank_urgent[u][head_entry])
      else $error("bank %0d holds an urgent entry and its head %0d is not urgent", u, head_entry);
    end
  endgenerate

  // ==========================================================================
  // Maintenance grants
  // ==========================================================================

  // Bank state after the command in the slot register
  wire slot_col = slot_valid && !slot_maint && (slot_op inside {MDC_OP_RD, MDC_OP_WR, MDC_OP_MWR});
  wire slot_all_close = slot_valid && (slot_op inside {MDC_OP_PREA, MDC_OP_REFAB, MDC_OP_SRE});
  wire slot_bank_close = slot_valid && ((slot_op == MDC_OP_PRE) || (slot_col && slot_ap));
  wire slot_pair_close = slot_valid && (slot_op == MDC_OP_REFPB);
  wire slot_opens = slot_valid && (slot_op == MDC_OP_ACT);
  logic [15:0] open_after;
  logic [15:0] opening;

  always_comb begin
    for (int b = 0; b < 16; b++) begin
      opening[b] = slot_opens && (slot_bank == 4'(b));
      open_after[b] = (sched_bank_open[b] && !slot_all_close &&
                       !(slot_bank_close && (slot_bank == 4'(b))) &&
                       !(slot_pair_close && (slot_bank[2:0] == 3'(b)))) || opening[b];
    end
  end

  genvar r;
  generate
    for (r = 0; r < 4; r = r + 1) begin : g_req
      a_grant_not_in_slot :
      assert property (@(posedge clk) disable iff (!rst_n)
          mreq_grant[r] |-> !(slot_valid && slot_maint && (slot_mreq == 2'(r))))
      else $error("requester %0d granted while its command is in the slot register", r);
    end
  endgenerate

  a_maint_pre_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid && pick_maint && (pick_op == MDC_OP_PRE) |-> open_after[pick_bank])
  else $error("maintenance PRE to bank %0d, which is closed after the slot command", pick_bank);

  a_maint_refpb_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid && pick_maint && (pick_op == MDC_OP_REFPB) |->
      !sched_bank_open[{1'b0, pick_bank[2:0]}] && !sched_bank_open[{1'b1, pick_bank[2:0]}] &&
      !opening[{1'b0, pick_bank[2:0]}] && !opening[{1'b1, pick_bank[2:0]}])
  else $error("REFPB to pair %0d with a bank open or being opened", pick_bank[2:0]);

  // ==========================================================================
  // Entry drop in the slot
  // ==========================================================================

  a_slot_loads_pick :
  assert property (@(posedge clk) disable iff (!rst_n) slot_valid_q == $past(pick_valid))
  else $error("slot register does not hold the pick of the previous cycle");

  a_drop_power_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_valid_q && !slot_valid |-> pwr_entry_drop && slot_maint &&
      (slot_mreq == 2'(MDC_MREQ_POWER)) && (slot_op inside {MDC_OP_PREA, MDC_OP_PDE, MDC_OP_SRE}))
  else $error("slot command %0d dropped that is not a power-state entry", slot_op);

  a_drop_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_valid_q && pwr_entry_drop && slot_maint && (slot_mreq == 2'(MDC_MREQ_POWER)) |->
      !slot_valid)
  else $error("power-state entry in the slot went out against the entry drop");

  // ==========================================================================
  // One-hot slot fields
  // ==========================================================================

  // Classes in the order of the timing engine's table: ACT, RD, WR, PRE,
  // PREA, REFAB, REFPB, MR, PDE, PDX, SRE, SRX, ZQS, ZQL, RDA, WRA
  wire slot_rd = slot_op == MDC_OP_RD;
  wire slot_wr = slot_op inside {MDC_OP_WR, MDC_OP_MWR};
  wire [15:0] slot_cmd_expected = !slot_valid ? 16'd0 : {
    slot_wr && slot_ap,
    slot_rd && slot_ap,
    slot_op == MDC_OP_ZQL,
    slot_op == MDC_OP_ZQS,
    slot_op == MDC_OP_SRX,
    slot_op == MDC_OP_SRE,
    slot_op == MDC_OP_PDX,
    slot_op == MDC_OP_PDE,
    slot_op inside {MDC_OP_MRW, MDC_OP_MRR},
    slot_op == MDC_OP_REFPB,
    slot_op == MDC_OP_REFAB,
    slot_op == MDC_OP_PREA,
    slot_op == MDC_OP_PRE,
    slot_wr,
    slot_rd,
    slot_op == MDC_OP_ACT
  };

  a_slot_cmd_decoded :
  assert property (@(posedge clk) disable iff (!rst_n) slot_cmd == slot_cmd_expected)
  else $error("slot classes %h do not match opcode %0d (valid %0d, ap %0d)", slot_cmd, slot_op,
              slot_valid, slot_ap);

  a_slot_bank_decoded :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_valid |-> slot_bank_hot == (16'd1 << slot_bank))
  else $error("slot bank %h does not match bank %0d", slot_bank_hot, slot_bank);

  // ==========================================================================
  // Slot copies
  // ==========================================================================

  a_copy_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
      (slot_cmd_pick == slot_cmd) && (slot_bank_pick == slot_bank_hot))
  else $error("pick copy of the slot classes or bank differs");

  a_copy_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      (slot_cmd_group == {4{slot_cmd}}) && (slot_bank_hot_group == {4{slot_bank_hot}}))
  else $error("bank-group copy of the slot classes or bank differs");

  a_copy_first_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
      (slot_col_s1 == slot_col) && (slot_qidx_s1 == slot_qidx))
  else $error("first-stage copy of the slot column command differs");

  a_copy_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      {slot_valid_txq, slot_op_txq, slot_bank_txq, slot_ap_txq, slot_maint_txq} ==
      {slot_valid, slot_op, slot_bank, slot_ap, slot_maint})
  else $error("queue copy of the slot differs");

  a_copy_requesters :
  assert property (@(posedge clk) disable iff (!rst_n)
      {slot_valid_req, slot_op_req, slot_bank_req, slot_ap_req, slot_maint_req, slot_mreq_req} ==
      {slot_valid, slot_op, slot_bank, slot_ap, slot_maint, slot_mreq})
  else $error("requester copy of the slot differs");

  // ==========================================================================
  // Heads
  // ==========================================================================

  genvar b;
  generate
    for (b = 0; b < 16; b = b + 1) begin : g_head
      wire [4:0] op = head_op[b*5+:5];
      wire head_col = op inside {MDC_OP_RD, MDC_OP_WR, MDC_OP_MWR};
      wire [IDX_W-1:0] idx = head_idx[b*IDX_W+:IDX_W];
      wire [15:0] row = txq_row[idx*16+:16];

      // The second stage reads the row, column, port and buffer slot of a
      // granted head from the queue by its index, so the entry must still be
      // queued on the head's bank.
      a_head_entry_queued :
      assert property (@(posedge clk) disable iff (!rst_n)
          head_usable[b] |-> txq_ready[idx] && (txq_bank[idx*4+:4] == b))
      else $error("head %0d names entry %0d, which is not queued on its bank", b, idx);

      a_picked_head_retires :
      assert property (@(posedge clk) disable iff (!rst_n) s2_grant_head[b] |=> !head_usable[b])
      else $error("head %0d usable right after its pick", b);

      a_head_col_consistent :
      assert property (@(posedge clk) disable iff (!rst_n)
          head_usable[b] && head_col |-> sched_bank_open[b] &&
          (sched_bank_row[b*16+:16] == row))
      else $error("head %0d column command against a stale bank state", b);

      a_head_act_consistent :
      assert property (@(posedge clk) disable iff (!rst_n)
          head_usable[b] && (op == MDC_OP_ACT) |-> !sched_bank_open[b])
      else $error("head %0d ACT against an open bank", b);

      a_head_pre_consistent :
      assert property (@(posedge clk) disable iff (!rst_n)
          head_usable[b] && (op == MDC_OP_PRE) |-> sched_bank_open[b] &&
          (sched_bank_row[b*16+:16] != row))
      else $error("head %0d PRE against a stale bank state", b);
    end
  endgenerate

endmodule

bind mdc_sched mdc_sched_chk #(
    .DEPTH(DEPTH),
    .IDX_W(IDX_W)
) u_sched_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .init_done      (init_done),
    .sched_hold     (sched_hold),
    .pif_rd_block   (pif_rd_block),
    .pwr_entry_drop (pwr_entry_drop),
    .mreq_valid     (mreq_valid),
    .mreq_force     (mreq_force),
    .mreq_banks     (mreq_banks),
    .mreq_grant     (mreq_grant),
    .pick_valid     (pick_valid),
    .pick_op        (pick_op),
    .pick_bank      (pick_bank),
    .pick_qidx      (pick_qidx),
    .pick_maint     (pick_maint),
    .sched_bank_open(sched_bank_open),
    .slot_valid_q   (slot_valid_q),
    .slot_valid     (slot_valid),
    .slot_op        (slot_op),
    .slot_bank      (slot_bank),
    .slot_ap        (slot_ap),
    .slot_maint     (slot_maint),
    .slot_mreq      (slot_mreq),
    .slot_cmd       (slot_cmd),
    .slot_bank_hot  (slot_bank_hot),
    .slot_cmd_pick  (slot_cmd_pick),
    .slot_bank_pick (slot_bank_pick),
    .slot_cmd_group (slot_cmd_group),
    .slot_bank_hot_group(slot_bank_hot_group),
    .slot_col_s1    (slot_col_s1),
    .slot_qidx_s1   (slot_qidx_s1),
    .slot_qidx      (slot_qidx),
    .slot_valid_txq (slot_valid_txq),
    .slot_op_txq    (slot_op_txq),
    .slot_bank_txq  (slot_bank_txq),
    .slot_ap_txq    (slot_ap_txq),
    .slot_maint_txq (slot_maint_txq),
    .slot_valid_req (slot_valid_req),
    .slot_op_req    (slot_op_req),
    .slot_bank_req  (slot_bank_req),
    .slot_ap_req    (slot_ap_req),
    .slot_maint_req (slot_maint_req),
    .slot_mreq_req  (slot_mreq_req),
    .sched_bank_row (sched_bank_row),
    .s2_grant_head  (s2_grant_head),
    .s2_rowchg      (s2_rowchg),
    .head_usable    (head_usable),
    .head_op        (head_op),
    .head_idx       (head_idx),
    .txq_ready      (txq_ready),
    .txq_write      (txq_write),
    .txq_starve_eff (txq_starve_eff),
    .txq_urg_eff    (txq_urg_eff),
    .txq_bank       (txq_bank),
    .txq_row        (txq_row),
    .txq_age        (txq_age)
);
