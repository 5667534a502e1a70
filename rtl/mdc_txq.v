// ============================================================================
// mdc_txq.v : channel transaction queue
// ============================================================================

module mdc_txq #(
    parameter DEPTH = 48,
    parameter IDX_W = 6
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Configuration
    // ------------------------------------------------------------------------
    input wire [31:0] cfg_txq,
    input wire        urgent_active,

    // ------------------------------------------------------------------------
    // Insertion from the QoS arbiter
    // ------------------------------------------------------------------------
    input  wire        ins_valid,
    input  wire        ins_write,
    input  wire [ 1:0] ins_port,
    input  wire [ 6:0] ins_bslot,
    input  wire [ 3:0] ins_bank,
    input  wire [15:0] ins_row,
    input  wire [ 5:0] ins_col,
    input  wire        ins_masked,
    output wire        txq_acc_rd,
    output wire        txq_acc_urg,
    output wire        txq_acc_wr,

    // ------------------------------------------------------------------------
    // Slot broadcast
    // ------------------------------------------------------------------------
    input wire             slot_valid,
    input wire [      4:0] slot_op,
    input wire [      3:0] slot_bank,
    input wire [     15:0] slot_row,
    input wire             slot_ap,
    input wire [IDX_W-1:0] slot_qidx,
    input wire             slot_maint,

    // ------------------------------------------------------------------------
    // Bank table
    // ------------------------------------------------------------------------
    input wire [ 15:0] sched_bank_open,
    input wire [255:0] sched_bank_row,

    // ------------------------------------------------------------------------
    // Entry state to the scheduler
    // ------------------------------------------------------------------------
    output wire [      DEPTH-1:0] txq_ready,
    output wire [      DEPTH-1:0] txq_write,
    output wire [      DEPTH-1:0] txq_masked,
    output wire [      DEPTH-1:0] txq_hit,
    output wire [      DEPTH-1:0] txq_bopen,
    output wire [      DEPTH-1:0] txq_depblk,
    output wire [      DEPTH-1:0] txq_rd_eff,
    output wire [      DEPTH-1:0] txq_wr_eff,
    output wire [      DEPTH-1:0] txq_starve_eff,
    output wire [      DEPTH-1:0] txq_urg_eff,
    output wire [      DEPTH-1:0] txq_mate,
    output wire [    DEPTH*4-1:0] txq_bank,
    output wire [   DEPTH*16-1:0] txq_row,
    output wire [    DEPTH*6-1:0] txq_col,
    output wire [    DEPTH*2-1:0] txq_port,
    output wire [    DEPTH*7-1:0] txq_bslot,
    output wire [   DEPTH*16-1:0] txq_age,
    output wire [DEPTH*DEPTH-1:0] txq_older,
    output reg  [            6:0] txq_wcount,
    output reg                    txq_wr_starved,
    output reg                    txq_urg_wait,

    // ------------------------------------------------------------------------
    // Status
    // ------------------------------------------------------------------------
    output wire       txq_empty,
    output reg  [6:0] txq_count
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mdc_defs.vh"
  `include "mdc_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam AGE_W = 16;
  localparam CNT_W = MDC_TXQ_CNT_W;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};
  localparam [1:0] DISPLAY_PORT = 2'd2;
  localparam [31:0] DEPTH_WORD = DEPTH;
  localparam [CNT_W:0] DEPTH_CNT = DEPTH_WORD[CNT_W:0];

  // ==========================================================================
  // Configuration fields
  // ==========================================================================

  wire [7:0] cfg_urg_rsv = cfg_txq[TXQ_URG_RSV_LSB+:8];
  wire [7:0] cfg_wr_cap = cfg_txq[TXQ_WR_CAP_LSB+:8];
  wire [15:0] cfg_starve = cfg_txq[TXQ_STARVE_LSB+:TXQ_STARVE_W];

  // ==========================================================================
  // Entry state
  // ==========================================================================

  reg [DEPTH-1:0] txq_valid_q;
  reg [DEPTH-1:0] txq_settled_q;
  reg [DEPTH-1:0] txq_write_q;
  reg [DEPTH-1:0] txq_masked_q;
  reg [DEPTH-1:0] txq_hit_q;
  reg [DEPTH-1:0] txq_bopen_q;
  reg [DEPTH-1:0] txq_starved_q;
  reg [DEPTH-1:0] txq_depblk_q;
  reg [DEPTH-1:0] txq_rd_eff_q;
  reg [DEPTH-1:0] txq_wr_eff_q;
  reg [DEPTH-1:0] txq_starve_eff_q;
  reg [DEPTH-1:0] txq_urg_eff_q;
  reg [DEPTH-1:0] txq_mate_q;
  reg [3:0] txq_bank_q[0:DEPTH-1];
  reg [15:0] txq_row_q[0:DEPTH-1];
  reg [5:0] txq_col_q[0:DEPTH-1];
  reg [1:0] txq_port_q[0:DEPTH-1];
  reg [6:0] txq_bslot_q[0:DEPTH-1];
  reg [AGE_W-1:0] txq_age_q[0:DEPTH-1];

  // Row i of each matrix belongs to entry i
  reg [DEPTH-1:0] txq_dep_q[0:DEPTH-1];
  reg [DEPTH-1:0] txq_older_q[0:DEPTH-1];
  reg [DEPTH-1:0] txq_same_row_q[0:DEPTH-1];

  // Insertion stage
  reg txq_ins_valid_i;
  reg txq_ins_write_i;
  reg [1:0] txq_ins_port_i;
  reg [6:0] txq_ins_bslot_i;
  reg [3:0] txq_ins_bank_i;
  reg [15:0] txq_ins_row_i;
  reg [5:0] txq_ins_col_i;
  reg txq_ins_masked_i;
  reg [DEPTH-1:0] txq_alloc_q;
  reg txq_urgent_active_q;

  // ==========================================================================
  // Slot decode
  // ==========================================================================

  wire slot_traffic = slot_valid && !slot_maint;
  wire slot_is_col = slot_traffic &&
      ((slot_op == MDC_OP_RD) || (slot_op == MDC_OP_WR) || (slot_op == MDC_OP_MWR));
  wire slot_is_act = slot_valid && (slot_op == MDC_OP_ACT);
  wire slot_is_pre = slot_valid && (slot_op == MDC_OP_PRE);
  wire slot_all_close = slot_valid &&
      ((slot_op == MDC_OP_PREA) || (slot_op == MDC_OP_REFAB) || (slot_op == MDC_OP_SRE));
  wire slot_is_refpb = slot_valid && (slot_op == MDC_OP_REFPB);

  reg [15:0] slot_close_bank;
  reg [15:0] slot_act_bank;
  integer b;
  always @(*) begin
    for (b = 0; b < MDC_NUM_BANKS; b = b + 1) begin
      slot_act_bank[b] = slot_is_act && (slot_bank == b[3:0]);
      slot_close_bank[b] = slot_all_close ||
          ((slot_is_pre || (slot_is_col && slot_ap)) && (slot_bank == b[3:0])) ||
          (slot_is_refpb && (slot_bank[2:0] == b[2:0]));
    end
  end

  wire [DEPTH-1:0] txq_leave;
  genvar e;
  generate
    for (e = 0; e < DEPTH; e = e + 1) begin : g_leave
      localparam [31:0] ENTRY_WORD = e;
      assign txq_leave[e] = slot_is_col && (slot_qidx == ENTRY_WORD[IDX_W-1:0]);
    end
  endgenerate

  wire [DEPTH-1:0] txq_stay = txq_valid_q & ~txq_leave;

  // ==========================================================================
  // Insertion stage register
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txq_ins_valid_i <= 1'b0;
      txq_urgent_active_q <= 1'b0;
    end else begin
      txq_ins_valid_i <= ins_valid;
      txq_urgent_active_q <= urgent_active;
    end
  end

  always @(posedge clk) begin
    if (ins_valid) begin
      txq_ins_write_i <= ins_write;
      txq_ins_port_i <= ins_port;
      txq_ins_bslot_i <= ins_bslot;
      txq_ins_bank_i <= ins_bank;
      txq_ins_row_i <= ins_row;
      txq_ins_col_i <= ins_col;
      txq_ins_masked_i <= ins_masked;
    end
  end

  // ==========================================================================
  // Address compare against every entry
  // ==========================================================================

  wire [DEPTH-1:0] cmp_same_row;
  wire [DEPTH-1:0] cmp_same_bank;
  wire [DEPTH-1:0] cmp_dep;
  wire [DEPTH-1:0] txq_ins_onehot = txq_alloc_q & {DEPTH{txq_ins_valid_i}};

  generate
    for (e = 0; e < DEPTH; e = e + 1) begin : g_cmp
      assign cmp_same_bank[e] = (txq_bank_q[e] == txq_ins_bank_i);
      assign cmp_same_row[e] = txq_stay[e] && cmp_same_bank[e] && (txq_row_q[e] == txq_ins_row_i);
      // Reads never wait on reads
      assign cmp_dep[e] = cmp_same_row[e] && (txq_col_q[e] == txq_ins_col_i) &&
          (txq_ins_write_i || txq_write_q[e]);
    end
  endgenerate

  // Hit of the new entry, including the command in the slot now
  wire [15:0] ins_open_row = sched_bank_row[txq_ins_bank_i*16+:16];
  reg ins_hit;
  reg ins_bopen;
  always @(*) begin
    ins_bopen = sched_bank_open[txq_ins_bank_i];
    ins_hit   = ins_bopen && (ins_open_row == txq_ins_row_i);
    if (slot_act_bank[txq_ins_bank_i]) begin
      ins_bopen = 1'b1;
      ins_hit   = (slot_row == txq_ins_row_i);
    end else if (slot_close_bank[txq_ins_bank_i]) begin
      ins_bopen = 1'b0;
      ins_hit   = 1'b0;
    end
  end

  // ==========================================================================
  // Entry fields
  // ==========================================================================

  generate
    for (e = 0; e < DEPTH; e = e + 1) begin : g_entry
      wire ins_here = txq_ins_onehot[e];
      wire act_here = slot_act_bank[txq_bank_q[e]];
      wire close_here = slot_close_bank[txq_bank_q[e]];

      // Payload
      always @(posedge clk) begin
        if (ins_here) begin
          txq_bank_q[e] <= txq_ins_bank_i;
          txq_row_q[e] <= txq_ins_row_i;
          txq_col_q[e] <= txq_ins_col_i;
          txq_port_q[e] <= txq_ins_port_i;
          txq_bslot_q[e] <= txq_ins_bslot_i;
          txq_write_q[e] <= txq_ins_write_i;
          txq_masked_q[e] <= txq_ins_masked_i;
        end
      end

      // Valid, bank state and age
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          txq_valid_q[e] <= 1'b0;
          txq_settled_q[e] <= 1'b0;
          txq_hit_q[e] <= 1'b0;
          txq_bopen_q[e] <= 1'b0;
          txq_age_q[e] <= {AGE_W{1'b0}};
          txq_starved_q[e] <= 1'b0;
        end else if (ins_here) begin
          txq_valid_q[e] <= 1'b1;
          txq_settled_q[e] <= 1'b0;
          txq_hit_q[e] <= ins_hit;
          txq_bopen_q[e] <= ins_bopen;
          txq_age_q[e] <= {AGE_W{1'b0}};
          txq_starved_q[e] <= 1'b0;
        end else begin
          txq_valid_q[e]   <= txq_stay[e];
          txq_settled_q[e] <= txq_stay[e];
          if (act_here) begin
            txq_bopen_q[e] <= 1'b1;
            txq_hit_q[e]   <= (txq_row_q[e] == slot_row);
          end else if (close_here) begin
            txq_bopen_q[e] <= 1'b0;
            txq_hit_q[e]   <= 1'b0;
          end
          if (txq_age_q[e] != AGE_MAX) txq_age_q[e] <= txq_age_q[e] + 1'b1;
          txq_starved_q[e] <= txq_stay[e] && (cfg_starve != 16'd0) && (txq_age_q[e] >= cfg_starve);
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Dependency, age and same-row matrices
  // ==========================================================================

  // Every entry that stays is older than the new one. Entries on other banks
  // are never compared by the age select, so their age bits are held at 1.
  generate
    for (e = 0; e < DEPTH; e = e + 1) begin : g_matrix
      localparam [DEPTH-1:0] SELF = {{(DEPTH - 1) {1'b0}}, 1'b1} << e;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          txq_dep_q[e] <= {DEPTH{1'b0}};
          txq_older_q[e] <= {DEPTH{1'b1}};
          txq_same_row_q[e] <= {DEPTH{1'b0}};
        end else if (txq_ins_onehot[e]) begin
          txq_dep_q[e] <= cmp_dep;
          txq_older_q[e] <= ~(txq_stay & cmp_same_bank) | SELF;
          txq_same_row_q[e] <= cmp_same_row;
        end else begin
          txq_dep_q[e] <= txq_dep_q[e] & ~txq_leave & ~txq_ins_onehot;
          txq_older_q[e] <= txq_older_q[e] | txq_ins_onehot;
          txq_same_row_q[e] <= (txq_same_row_q[e] & ~txq_ins_onehot) |
              (txq_ins_onehot & {DEPTH{cmp_same_row[e]}});
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Per-entry summaries
  // ==========================================================================

  // Each override walks one dependency step per cycle, so a chain settles
  // within a few cycles. A stale bit only delays a policy decision.
  wire [DEPTH-1:0] port_is_display;
  wire [DEPTH-1:0] dep_col         [0:DEPTH-1];
  wire [DEPTH-1:0] sum_depblk;
  wire [DEPTH-1:0] sum_rd_pass;
  wire [DEPTH-1:0] sum_wr_pass;
  wire [DEPTH-1:0] sum_starve_pass;
  wire [DEPTH-1:0] sum_urg_pass;
  wire [DEPTH-1:0] sum_mate;

  genvar d;
  generate
    for (e = 0; e < DEPTH; e = e + 1) begin : g_sum
      for (d = 0; d < DEPTH; d = d + 1) begin : g_col
        assign dep_col[e][d] = txq_dep_q[d][e];
      end
      assign port_is_display[e] = (txq_port_q[e] == DISPLAY_PORT);
      assign sum_depblk[e] = |txq_dep_q[e];
      assign sum_mate[e] = |(txq_same_row_q[e] & txq_stay);
      assign sum_rd_pass[e] = |(txq_rd_eff_q & dep_col[e]);
      assign sum_wr_pass[e] = |(txq_wr_eff_q & dep_col[e]);
      assign sum_starve_pass[e] = |(txq_starve_eff_q & dep_col[e]);
      assign sum_urg_pass[e] = |(txq_urg_eff_q & dep_col[e]);
    end
  endgenerate

  wire [DEPTH-1:0] txq_urgent = txq_valid_q & ~txq_write_q & port_is_display &
      {DEPTH{txq_urgent_active_q}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txq_depblk_q <= {DEPTH{1'b0}};
      txq_rd_eff_q <= {DEPTH{1'b0}};
      txq_wr_eff_q <= {DEPTH{1'b0}};
      txq_starve_eff_q <= {DEPTH{1'b0}};
      txq_urg_eff_q <= {DEPTH{1'b0}};
      txq_mate_q <= {DEPTH{1'b0}};
    end else begin
      txq_depblk_q <= sum_depblk;
      txq_rd_eff_q <= txq_stay & (~txq_write_q | sum_rd_pass);
      txq_wr_eff_q <= txq_stay & (txq_write_q | sum_wr_pass);
      txq_starve_eff_q <= txq_stay & (txq_starved_q | sum_starve_pass);
      txq_urg_eff_q <= txq_stay & (txq_urgent | sum_urg_pass);
      txq_mate_q <= sum_mate;
    end
  end

  // ==========================================================================
  // Free entry for the next insertion
  // ==========================================================================

  wire [DEPTH-1:0] txq_free = ~txq_valid_q & ~txq_ins_onehot;
  wire [DEPTH-1:0] txq_first_free;

  generate
    for (e = 0; e < DEPTH; e = e + 1) begin : g_free
      localparam [DEPTH-1:0] BELOW = ~({DEPTH{1'b1}} << e);
      assign txq_first_free[e] = txq_free[e] && !(|(txq_free & BELOW));
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) txq_alloc_q <= {DEPTH{1'b0}};
    else txq_alloc_q <= txq_first_free;
  end

  // ==========================================================================
  // Occupancy and admission
  // ==========================================================================

  wire leave_any = |txq_leave;
  wire leave_write = |(txq_leave & txq_write_q);
  wire [6:0] count_next = txq_count + {6'd0, txq_ins_valid_i} - {6'd0, leave_any};
  wire [6:0] wcount_next = txq_wcount + {6'd0, txq_ins_valid_i & txq_ins_write_i} -
      {6'd0, leave_write};

  // The flags are registered once for each outcome of the insertion offered
  // in this cycle and picked in the next one by the insertion stage register.
  // That keeps the arbiter's grant, and the hazard heads behind it, off the
  // occupancy adders.
  wire [CNT_W:0] occupancy_idle = {1'b0, count_next};
  wire [CNT_W:0] occupancy_ins = {1'b0, count_next} + {{CNT_W{1'b0}}, 1'b1};
  wire [CNT_W:0] write_occupancy_idle = {1'b0, wcount_next};
  wire [CNT_W:0] write_occupancy_ins = {1'b0, wcount_next} + {{CNT_W{1'b0}}, 1'b1};
  wire [8:0] reserved_room_idle = {1'b0, occupancy_idle} + {1'b0, cfg_urg_rsv};
  wire [8:0] reserved_room_ins = {1'b0, occupancy_ins} + {1'b0, cfg_urg_rsv};
  wire room_idle = (reserved_room_idle < {1'b0, DEPTH_CNT});
  wire room_ins = (reserved_room_ins < {1'b0, DEPTH_CNT});
  wire write_uncapped = (cfg_wr_cap == 8'd0);
  wire write_room_idle = write_uncapped || ({1'b0, write_occupancy_idle} < {1'b0, cfg_wr_cap});
  wire write_room_ins = write_uncapped || ({1'b0, write_occupancy_ins} < {1'b0, cfg_wr_cap});
  wire write_starved_any = |(txq_valid_q & txq_write_q & txq_starved_q);

  reg txq_acc_rd_idle_q;
  reg txq_acc_rd_ins_q;
  reg txq_acc_urg_idle_q;
  reg txq_acc_urg_ins_q;
  reg txq_acc_wr_idle_q;
  reg txq_acc_wr_after_rd_q;
  reg txq_acc_wr_after_wr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txq_count <= 7'd0;
      txq_wcount <= 7'd0;
      txq_acc_rd_idle_q <= 1'b0;
      txq_acc_rd_ins_q <= 1'b0;
      txq_acc_urg_idle_q <= 1'b0;
      txq_acc_urg_ins_q <= 1'b0;
      txq_acc_wr_idle_q <= 1'b0;
      txq_acc_wr_after_rd_q <= 1'b0;
      txq_acc_wr_after_wr_q <= 1'b0;
      txq_wr_starved <= 1'b0;
      txq_urg_wait <= 1'b0;
    end else begin
      txq_count <= count_next;
      txq_wcount <= wcount_next;
      txq_wr_starved <= write_starved_any;
      txq_urg_wait <= |txq_urgent;
      txq_acc_urg_idle_q <= (occupancy_idle < DEPTH_CNT) && !write_starved_any;
      txq_acc_urg_ins_q <= (occupancy_ins < DEPTH_CNT) && !write_starved_any;
      txq_acc_rd_idle_q <= room_idle && !write_starved_any;
      txq_acc_rd_ins_q <= room_ins && !write_starved_any;
      txq_acc_wr_idle_q <= room_idle && write_room_idle;
      txq_acc_wr_after_rd_q <= room_ins && write_room_idle;
      txq_acc_wr_after_wr_q <= room_ins && write_room_ins;
    end
  end

  assign txq_acc_rd = txq_ins_valid_i ? txq_acc_rd_ins_q : txq_acc_rd_idle_q;
  assign txq_acc_urg = txq_ins_valid_i ? txq_acc_urg_ins_q : txq_acc_urg_idle_q;
  assign txq_acc_wr = !txq_ins_valid_i ? txq_acc_wr_idle_q :
      txq_ins_write_i ? txq_acc_wr_after_wr_q : txq_acc_wr_after_rd_q;

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign txq_ready = txq_valid_q & txq_settled_q;
  assign txq_write = txq_write_q;
  assign txq_masked = txq_masked_q;
  assign txq_hit = txq_hit_q;
  assign txq_bopen = txq_bopen_q;
  assign txq_depblk = txq_depblk_q;
  assign txq_rd_eff = txq_rd_eff_q;
  assign txq_wr_eff = txq_wr_eff_q;
  assign txq_starve_eff = txq_starve_eff_q;
  assign txq_urg_eff = txq_urg_eff_q;
  assign txq_mate = txq_mate_q;
  assign txq_empty = (txq_count == 7'd0);

  generate
    for (e = 0; e < DEPTH; e = e + 1) begin : g_out
      assign txq_bank[e*4+:4] = txq_bank_q[e];
      assign txq_row[e*16+:16] = txq_row_q[e];
      assign txq_col[e*6+:6] = txq_col_q[e];
      assign txq_port[e*2+:2] = txq_port_q[e];
      assign txq_bslot[e*7+:7] = txq_bslot_q[e];
      assign txq_age[e*16+:16] = txq_age_q[e];
      assign txq_older[e*DEPTH+:DEPTH] = txq_older_q[e];
    end
  endgenerate

endmodule
