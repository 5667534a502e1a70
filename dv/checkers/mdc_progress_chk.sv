// ============================================================================
// mdc_progress_chk.sv : queued chunks issue within the service bound
// ============================================================================

module mdc_progress_chk #(
    parameter int DEPTH = 48,
    parameter int IDX_W = 6
) (
    input logic                clk,
    input logic                rst_n,
    input logic [        31:0] cfg_txq,
    input logic [        31:0] cfg_sched0,
    input logic [       511:0] tset_active,
    input logic                tset_swap,
    input logic                init_done,
    input logic                sched_hold,
    input logic [         3:0] mreq_valid,
    input logic [         3:0] mreq_force,
    input logic [         1:0] st_pstate,
    input logic                st_oos,
    input logic                ins_valid,
    input logic                ins_write,
    input logic [         1:0] ins_port,
    input logic [         6:0] ins_bslot,
    input logic [         3:0] ins_bank,
    input logic                slot_valid,
    input logic [         4:0] slot_op,
    input logic [   IDX_W-1:0] slot_qidx,
    input logic                slot_maint,
    input logic [   DEPTH-1:0] txq_write,
    input logic [ DEPTH*2-1:0] txq_port,
    input logic [ DEPTH*7-1:0] txq_bslot
);

  `include "mdc_defs.vh"
  `include "mdc_regmap.vh"
  `include "mdc_tset.vh"

  localparam int RECS = 2 * DEPTH;

  // ==========================================================================
  // Service bound of the active set
  // ==========================================================================

  function automatic int unsigned field(input int lsb, input int width);
    return int'({16'd0, tset_active[lsb+:16]} & ((32'd1 << width) - 1));
  endfunction

  function automatic int unsigned larger(input int unsigned a, input int unsigned b);
    return (a > b) ? a : b;
  endfunction

  int unsigned starve;
  int unsigned batch_max;
  int unsigned row_cycle;
  int unsigned bound;
  int unsigned window_hold;

  always_comb begin
    starve    = int'(cfg_txq[TXQ_STARVE_LSB+:TXQ_STARVE_W]);
    batch_max = int'(cfg_sched0[SCHED_BATCH_MAX_LSB+:6]);
    row_cycle = batch_max * larger(field(TS_TCCDL_LSB, TS_TCCDL_W), field(TS_CACOL_LSB, TS_CACOL_W)) +
                larger(field(TS_TWTRL_LSB, TS_TWTRL_W), field(TS_TRTW_LSB, TS_TRTW_W)) +
                field(TS_TRAS_LSB, TS_TRAS_W) +
                larger(field(TS_TRTP_LSB, TS_TRTP_W), field(TS_TWTP_LSB, TS_TWTP_W)) +
                field(TS_TRPPB_LSB, TS_TRPPB_W) + field(TS_TRCD_LSB, TS_TRCD_W);
    bound     = starve + row_cycle + 64;
  end

  // The bound is stated with a starvation limit and a batch limit set, after
  // initialization and outside out-of-step recovery. A chunk that was queued
  // in any cycle outside these conditions is exempt.
  wire disturbed = (starve == 0) || (batch_max == 0) || !init_done || st_oos;

  // ==========================================================================
  // Maintenance windows
  // ==========================================================================
  // A window is a run of cycles in which traffic is held for maintenance: a
  // hold, a maintenance deadline, a power state, a maintenance command in the
  // slot, or the time after one during which the device takes no traffic.

  always_comb begin
    window_hold = 0;
    if (slot_valid && slot_maint) begin
      case (slot_op)
        MDC_OP_PREA:  window_hold = field(TS_TRPAB_LSB, TS_TRPAB_W);
        MDC_OP_PRE:   window_hold = field(TS_TRPPB_LSB, TS_TRPPB_W);
        MDC_OP_REFAB: window_hold = field(TS_TRFCAB_LSB, TS_TRFCAB_W);
        MDC_OP_REFPB: window_hold = field(TS_TRFCPB_LSB, TS_TRFCPB_W);
        MDC_OP_MRW:   window_hold = larger(field(TS_TMRW_LSB, TS_TMRW_W), field(TS_TMRD_LSB, TS_TMRD_W));
        MDC_OP_MRR:   window_hold = field(TS_TMRD_LSB, TS_TMRD_W);
        MDC_OP_PDX:   window_hold = field(TS_TXP_LSB, TS_TXP_W);
        MDC_OP_SRX:   window_hold = field(TS_TXSR_LSB, TS_TXSR_W);
        MDC_OP_ZQS:   window_hold = field(TS_TZQLAT_LSB, TS_TZQLAT_W);
        MDC_OP_ZQL:   window_hold = field(TS_TZQLAT_LSB, TS_TZQLAT_W);
        default:      window_hold = 1;
      endcase
    end
  end

  int unsigned window_left;
  logic        in_window_q;

  // Some requesters tie their deadline flag high, so it counts only with a
  // request pending
  wire in_window = sched_hold || tset_swap || (|(mreq_valid & mreq_force)) || (st_pstate != 2'd0) ||
                   (slot_valid && slot_maint) || (window_left != 0);

  // ==========================================================================
  // Queued chunks
  // ==========================================================================
  // A chunk is named by port, direction and buffer slot, which are unique
  // among the chunks of one channel. Its age counts from the cycle after
  // ins_valid, when it is in the queue.

  typedef struct packed {
    logic [1:0] port;
    logic       write;
    logic [6:0] bslot;
  } name_t;

  name_t       rec_name    [RECS];
  logic        rec_valid   [RECS];
  longint      rec_arrival [RECS];
  logic [3:0]  rec_bank    [RECS];
  int unsigned rec_starve  [RECS];
  int unsigned starve_of   [RECS];
  int unsigned rec_older   [RECS];
  int unsigned rec_windows [RECS];
  longint      rec_held    [RECS];
  longint      rec_bound   [RECS];
  longint      now;
  longint      last_disturbed;
  int unsigned served;
  int unsigned starved_served;
  int unsigned exempt_served;
  int unsigned windows_seen;
  longint      worst_age;

  wire depart = slot_valid && !slot_maint &&
                ((slot_op == MDC_OP_RD) || (slot_op == MDC_OP_WR) || (slot_op == MDC_OP_MWR));

  name_t  depart_name;
  int     depart_index;
  int     free_index;
  logic   late;
  int     late_index;
  longint depart_age;
  logic   depart_exempt;

  always_comb begin
    depart_name  = '{txq_port[int'(slot_qidx)*2+:2], txq_write[int'(slot_qidx)],
                     txq_bslot[int'(slot_qidx)*7+:7]};
    depart_index = -1;
    free_index   = -1;
    late         = 1'b0;
    late_index   = -1;
    for (int i = 0; i < RECS; i++) begin
      if (rec_valid[i] && depart && (rec_name[i] == depart_name)) depart_index = i;
      if (!rec_valid[i] && free_index < 0) free_index = i;
    end

    // Bound of each chunk: one row cycle for itself and for every older chunk
    // counted in k (below), and one row cycle and the length of every
    // maintenance window during its wait. STARVE is the largest value in
    // force since the chunk was queued.
    for (int i = 0; i < RECS; i++) begin
      starve_of[i] = larger(rec_starve[i], starve);
      rec_bound[i] = longint'(starve_of[i]) + longint'(row_cycle) + 64 +
                     longint'(rec_older[i]) * longint'(row_cycle) +
                     longint'(rec_windows[i]) * longint'(row_cycle) + rec_held[i];
      if (rec_valid[i] && (i != depart_index) && !disturbed && (rec_arrival[i] > last_disturbed) &&
          (now - rec_arrival[i] >= rec_bound[i])) begin
        late       = 1'b1;
        late_index = i;
      end
    end
    depart_age    = (depart_index >= 0) ? now - rec_arrival[depart_index] : 0;
    depart_exempt = (depart_index >= 0) && (disturbed || (rec_arrival[depart_index] <= last_disturbed));
  end

  // Older chunks counted in k of the service bound: those of the same bank,
  // of either direction, and those of the other direction on the other
  // banks, which can hold the direction against the chunk. They are counted
  // up to the cycle the chunk passes STARVE. No older chunk can arrive after
  // it, so the last count stands.
  int unsigned older_count[RECS];

  always_comb begin
    for (int i = 0; i < RECS; i++) begin
      older_count[i] = 0;
      if (rec_valid[i] && (now - rec_arrival[i] <= longint'(starve_of[i]))) begin
        for (int j = 0; j < RECS; j++) begin
          if (j != i && rec_valid[j] && (rec_arrival[j] < rec_arrival[i]) &&
              ((rec_bank[j] == rec_bank[i]) || (rec_name[j].write != rec_name[i].write)))
            older_count[i]++;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < RECS; i++) rec_valid[i] <= 1'b0;
      now               <= 0;
      last_disturbed    <= 0;
      window_left       <= 0;
      in_window_q       <= 1'b0;
      windows_seen      <= 0;
      served            <= 0;
      starved_served    <= 0;
      exempt_served     <= 0;
      worst_age         <= 0;
    end else begin
      now <= now + 1;
      if (disturbed) last_disturbed <= now;

      in_window_q <= in_window;
      if (in_window && !in_window_q) windows_seen <= windows_seen + 1;
      if (window_hold > window_left) window_left <= window_hold;
      else if (window_left != 0) window_left <= window_left - 1;

      for (int i = 0; i < RECS; i++) begin
        rec_starve[i] <= starve_of[i];
        if (rec_valid[i] && (now >= rec_arrival[i])) begin
          if (now - rec_arrival[i] <= longint'(starve_of[i])) rec_older[i] <= older_count[i];
          if (in_window) rec_held[i] <= rec_held[i] + 1;
          if (in_window && (!in_window_q || now == rec_arrival[i])) rec_windows[i] <= rec_windows[i] + 1;
        end
      end

      if (depart_index >= 0) begin
        rec_valid[depart_index] <= 1'b0;
        if (depart_exempt) begin
          exempt_served <= exempt_served + 1;
        end else begin
          served <= served + 1;
          if (depart_age >= longint'(starve_of[depart_index])) starved_served <= starved_served + 1;
          if (depart_age > worst_age) worst_age <= depart_age;
        end
      end

      if (ins_valid && free_index >= 0) begin
        rec_valid[free_index]   <= 1'b1;
        rec_name[free_index]    <= '{ins_port, ins_write, ins_bslot};
        rec_arrival[free_index] <= now + 1;
        rec_bank[free_index]    <= ins_bank;
        rec_starve[free_index]  <= starve;
        rec_older[free_index]   <= 0;
        rec_windows[free_index] <= 0;
        rec_held[free_index]    <= 0;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Every column command belongs to a queued chunk
  a_progress_known :
  assert property (@(posedge clk) disable iff (!rst_n) depart |-> depart_index >= 0)
  else $error("column command for entry %0d, which holds no chunk the checker saw queued", slot_qidx);

  a_progress_room :
  assert property (@(posedge clk) disable iff (!rst_n) ins_valid |-> free_index >= 0)
  else $error("more chunks queued than the progress checker holds");

  // A chunk past its starvation limit issues within the rest of the bound
  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n) !late)
  else $error("chunk port %0d %s slot %0d bank %0d queued %0d cycles without its column command, bound %0d (STARVE %0d, k %0d older on the bank or of the other direction, %0d windows of %0d cycles, row cycle %0d)",
              rec_name[late_index].port, rec_name[late_index].write ? "write" : "read",
              rec_name[late_index].bslot, rec_bank[late_index], now - rec_arrival[late_index],
              rec_bound[late_index], starve_of[late_index], rec_older[late_index], rec_windows[late_index],
              rec_held[late_index], row_cycle);

  c_progress_starved :
  cover property (@(posedge clk) disable iff (!rst_n)
      depart && (depart_index >= 0) && !depart_exempt &&
      (depart_age >= longint'(starve_of[depart_index])));

  final
    $display("NOTE progress %m: %0d column commands checked against the service bound of %0d cycles and more, longest wait %0d cycles, %0d of them past STARVE, %0d exempt, %0d maintenance windows",
             served, bound, worst_age, starved_served, exempt_served, windows_seen);

endmodule

bind mdc_chan mdc_progress_chk #(
    .DEPTH(DEPTH),
    .IDX_W(IDX_W)
) u_progress_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .cfg_txq    (cfg_txq),
    .cfg_sched0 (cfg_sched0),
    .tset_active(tset_active),
    .tset_swap  (tset_swap),
    .init_done  (init_done),
    .sched_hold (sched_hold),
    .mreq_valid (mreq_valid),
    .mreq_force (mreq_force),
    .st_pstate  (st_pstate),
    .st_oos     (st_oos),
    .ins_valid  (ins_valid),
    .ins_write  (ins_write),
    .ins_port   (ins_port),
    .ins_bslot  (ins_bslot),
    .ins_bank   (ins_bank),
    .slot_valid (slot_valid),
    .slot_op    (slot_op),
    .slot_qidx  (slot_qidx),
    .slot_maint (slot_maint),
    .txq_write  (txq_write),
    .txq_port   (txq_port),
    .txq_bslot  (txq_bslot)
);
