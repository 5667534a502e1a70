// ============================================================================
// txq_formal.sv : transaction queue entry and order harness
// ============================================================================

module txq_formal #(
    parameter SETTLE = 2
) (
    input wire       clk,
    input wire       ins_req,
    input wire       ins_write,
    input wire       ins_masked,
    input wire [1:0] ins_port,
    input wire       ins_bank,
    input wire       ins_row,
    input wire       ins_col,
    input wire       pick_req,
    input wire [1:0] pick_idx
);

`include "mdc_defs.vh"

  localparam DEPTH = 4;
  localparam IDX_W = 2;
  localparam TAGS = 8;
  localparam TAG_W = 3;

  // ==========================================================================
  // Reset in the first cycle only
  // ==========================================================================

  wire rst_n;

  formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Symbolic admission settings, held for the run
  reg [31:0] cfg_txq;

  always @(posedge clk) begin
    cfg_txq <= cfg_txq;
  end

  // ==========================================================================
  // Queue
  // ==========================================================================

  wire                   txq_acc_rd;
  wire                   txq_acc_urg;
  wire                   txq_acc_wr;
  wire [DEPTH-1:0]       txq_ready;
  wire [DEPTH-1:0]       txq_write;
  wire [DEPTH-1:0]       txq_masked;
  wire [DEPTH-1:0]       txq_depblk;
  wire [DEPTH*4-1:0]     txq_bank;
  wire [DEPTH*16-1:0]    txq_row;
  wire [DEPTH*6-1:0]     txq_col;
  wire [DEPTH*7-1:0]     txq_bslot;
  wire [6:0]             txq_count;

  // Slot register of the scheduler model
  reg                    slot_valid_q;
  reg  [4:0]             slot_op_q;
  reg  [3:0]             slot_bank_q;
  reg  [15:0]            slot_row_q;
  reg  [IDX_W-1:0]       slot_qidx_q;
  reg  [TAG_W-1:0]       slot_tag_q;

  // Free tag for a new chunk
  reg  [TAGS-1:0]  live_q;
  wire [TAG_W-1:0] tag_free;
  wire             tag_full;

  formal_first_free #(
      .NUM  (TAGS),
      .IDX_W(TAG_W)
  ) u_tag_free (
      .used (live_q),
      .index(tag_free),
      .full (tag_full)
  );

  wire ins_admit = ins_write ? txq_acc_wr : txq_acc_rd;
  wire ins_valid = rst_n && ins_req && ins_admit && !tag_full;

  /* verilator lint_off PINCONNECTEMPTY */
  mdc_txq #(
      .DEPTH(DEPTH),
      .IDX_W(IDX_W)
  ) u_txq (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_txq        (cfg_txq),
      .urgent_active  (1'b0),
      .ins_valid      (ins_valid),
      .ins_write      (ins_write),
      .ins_port       (ins_port),
      .ins_bslot      ({4'd0, tag_free}),
      .ins_bank       ({3'd0, ins_bank}),
      .ins_row        ({15'd0, ins_row}),
      .ins_col        ({5'd0, ins_col}),
      .ins_masked     (ins_masked),
      .txq_acc_rd     (txq_acc_rd),
      .txq_acc_urg    (txq_acc_urg),
      .txq_acc_wr     (txq_acc_wr),
      .slot_valid     (slot_valid_q),
      .slot_op        (slot_op_q),
      .slot_bank      (slot_bank_q),
      .slot_row       (slot_row_q),
      .slot_ap        (1'b0),
      .slot_qidx      (slot_qidx_q),
      .slot_maint     (1'b0),
      .sched_bank_open(16'd0),
      .sched_bank_row (256'd0),
      .txq_ready      (txq_ready),
      .txq_write      (txq_write),
      .txq_masked     (txq_masked),
      .txq_hit        (),
      .txq_bopen      (),
      .txq_depblk     (txq_depblk),
      .txq_rd_eff     (),
      .txq_wr_eff     (),
      .txq_starve_eff (),
      .txq_urg_eff    (),
      .txq_mate       (),
      .txq_bank       (txq_bank),
      .txq_row        (txq_row),
      .txq_col        (txq_col),
      .txq_port       (),
      .txq_bslot      (txq_bslot),
      .txq_age        (),
      .txq_older      (),
      .txq_wcount     (),
      .txq_wr_starved (),
      .txq_urg_wait   (),
      .txq_empty      (),
      .txq_count      (txq_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Scheduler model
  // ==========================================================================

  // A column command goes to any entry that the queue shows ready and not
  // blocked by a dependency, except the one already in the slot register
  wire pick_ok = rst_n && pick_req && txq_ready[pick_idx] && !txq_depblk[pick_idx] &&
                 !(slot_valid_q && (slot_qidx_q == pick_idx));
  wire [4:0] pick_op = !txq_write[pick_idx] ? MDC_OP_RD :
                       txq_masked[pick_idx] ? MDC_OP_MWR : MDC_OP_WR;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= 1'b0;
    end else begin
      slot_valid_q <= pick_ok;
      slot_op_q    <= pick_op;
      slot_bank_q  <= txq_bank[pick_idx*4+:4];
      slot_row_q   <= txq_row[pick_idx*16+:16];
      slot_qidx_q  <= pick_idx;
      slot_tag_q   <= txq_bslot[pick_idx*7+:TAG_W];
    end
  end

  // ==========================================================================
  // Reference records
  // ==========================================================================

  // Each chunk in the queue has a tag, its address and direction, and the set
  // of chunks that were queued when it arrived
  reg  [2:0]      tag_addr_q  [0:TAGS-1];
  reg  [TAGS-1:0] tag_write_q;
  reg  [TAGS-1:0] tag_before_q[0:TAGS-1];
  reg  [1:0]      tag_age_q   [0:TAGS-1];

  wire            depart = slot_valid_q;
  wire [TAG_W-1:0] depart_tag = slot_tag_q;

  integer t;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= {TAGS{1'b0}};
    end else begin
      for (t = 0; t < TAGS; t = t + 1) begin
        tag_before_q[t] <= tag_before_q[t] & ~(depart ? ({{(TAGS - 1) {1'b0}}, 1'b1} << depart_tag) : {TAGS{1'b0}});
        tag_age_q[t]    <= (tag_age_q[t] == 2'd3) ? 2'd3 : tag_age_q[t] + 2'd1;
      end
      if (depart) live_q[depart_tag] <= 1'b0;
      if (ins_valid) begin
        live_q[tag_free]       <= 1'b1;
        tag_addr_q[tag_free]   <= {ins_bank, ins_row, ins_col};
        tag_write_q[tag_free]  <= ins_write;
        tag_before_q[tag_free] <= live_q & ~(depart ? ({{(TAGS - 1) {1'b0}}, 1'b1} << depart_tag) : {TAGS{1'b0}});
        tag_age_q[tag_free]    <= 2'd0;
      end
    end
  end

  // Queued chunks that the departing one must not pass
  reg [TAGS-1:0] conflict;
  integer c;
  always @(*) begin
    for (c = 0; c < TAGS; c = c + 1) begin
      conflict[c] = tag_before_q[depart_tag][c] && live_q[c] &&
                    (tag_addr_q[c] == tag_addr_q[depart_tag]) &&
                    (tag_write_q[c] || tag_write_q[depart_tag]);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // A chunk leaves once
  a_depart_once: assert property (@(posedge clk) !rst_n || !depart || live_q[depart_tag]);

  // Two accesses to one address, one of them a write, leave in arrival order
  a_order: assert property (@(posedge clk) !rst_n || !depart || (conflict == {TAGS{1'b0}}));

  // A departure that an earlier conflicting chunk held back, and a full queue
  wire depart_after_write = depart && tag_write_q[depart_tag] && (tag_before_q[depart_tag] != {TAGS{1'b0}});
  c_depart: cover property (@(posedge clk) rst_n && depart_after_write);
  c_full: cover property (@(posedge clk) rst_n && (txq_count == 7'd4));
  c_ins: cover property (@(posedge clk) rst_n && ins_valid);
  c_ready: cover property (@(posedge clk) rst_n && (txq_ready != 4'd0));
  c_pick: cover property (@(posedge clk) rst_n && pick_ok);

  genvar e;
  genvar g;
  generate
    for (e = 0; e < DEPTH; e = e + 1) begin : g_entry
      wire [TAG_W-1:0] tag = txq_bslot[e*7+:TAG_W];

      // Every entry holds a queued chunk, with its own address and direction
      wire [2:0] addr = {txq_bank[e*4], txq_row[e*16], txq_col[e*6]};
      wire [2:0] tag_addr = tag_addr_q[tag];
      wire       match = (addr == tag_addr) && (txq_write[e] == tag_write_q[tag]);

      a_live: assert property (@(posedge clk) !rst_n || !txq_ready[e] || live_q[tag]);
      a_fields: assert property (@(posedge clk) !rst_n || !txq_ready[e] || match);

      // No chunk is held twice
      for (g = e + 1; g < DEPTH; g = g + 1) begin : g_pair
        a_unique: assert property (@(posedge clk) !rst_n || !txq_ready[e] || !txq_ready[g] ||
                                   (txq_bslot[g*7+:TAG_W] != tag));
      end
    end

    // No chunk is lost: SETTLE cycles after arrival it is shown ready
    for (e = 0; e < TAGS; e = e + 1) begin : g_tag
      reg held;
      integer h;
      always @(*) begin
        held = 1'b0;
        for (h = 0; h < DEPTH; h = h + 1) begin
          if (txq_ready[h] && (txq_bslot[h*7+:TAG_W] == e)) held = 1'b1;
        end
      end
      wire [1:0] age = tag_age_q[e];
      a_present: assert property (@(posedge clk) !rst_n || !live_q[e] || (age < SETTLE) || held);
    end
  endgenerate

endmodule
