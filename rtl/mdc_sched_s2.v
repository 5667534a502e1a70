// ============================================================================
// mdc_sched_s2.v : scheduler second stage, legality and pick
// ============================================================================

module mdc_sched_s2 #(
    parameter IDX_W = 6
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Control
    // ------------------------------------------------------------------------
    input wire cfg_bank16,
    input wire init_done,
    input wire sched_hold,
    input wire pif_rd_block,
    input wire dir_write,
    input wire sched_lowpower,

    // ------------------------------------------------------------------------
    // Bank state and slot broadcast
    // ------------------------------------------------------------------------
    input wire [15:0] sched_bank_open,
    input wire [15:0] s1_hitsum_a,
    input wire [15:0] slot_cmd,
    input wire [15:0] slot_bank_hot,
    input wire [ 3:0] slot_req,
    input wire        slot_traffic_col,

    // ------------------------------------------------------------------------
    // Heads
    // ------------------------------------------------------------------------
    input wire [        15:0] head_usable,
    input wire [16*IDX_W-1:0] head_idx,
    input wire [    16*5-1:0] head_op,
    input wire [        15:0] head_ap_h,
    input wire [        15:0] head_starve_h,
    input wire [        15:0] head_urg_h,
    input wire [        15:0] head_rd_eff_h,
    input wire [        15:0] head_wr_eff_h,
    input wire [        15:0] head_depblk_h,
    input wire [   16*16-1:0] head_older,
    input wire [   16*16-1:0] head_before,
    input wire [        15:0] head_cls_starve,
    input wire [        15:0] head_cls_urgent,
    input wire [        15:0] head_cls_col,
    input wire [        15:0] head_cls_row_cur,
    input wire [        15:0] head_cls_row_other,
    input wire [        15:0] head_colblk,

    // ------------------------------------------------------------------------
    // Timing engine
    // ------------------------------------------------------------------------
    input wire [15:0] tm_act_ok,
    input wire [15:0] tm_rd_ok,
    input wire [15:0] tm_wr_ok,
    input wire [15:0] tm_mwr_ok,
    input wire [15:0] tm_pre_ok,
    input wire [15:0] tm_refpb_ok,
    input wire        tm_prea_ok,
    input wire        tm_refab_ok,
    input wire        tm_mrw_ok,
    input wire        tm_mrr_ok,
    input wire        tm_pde_ok,
    input wire        tm_pdx_ok,
    input wire        tm_sre_ok,
    input wire        tm_srx_ok,
    input wire        tm_zqs_ok,
    input wire        tm_zql_ok,

    // ------------------------------------------------------------------------
    // Maintenance requests
    // ------------------------------------------------------------------------
    input  wire [ 3:0] mreq_valid,
    input  wire [19:0] mreq_op,
    input  wire [15:0] mreq_bank,
    input  wire [31:0] mreq_mra,
    input  wire [31:0] mreq_mrop,
    input  wire [ 3:0] mreq_force,
    input  wire [63:0] mreq_banks,
    output wire [ 3:0] mreq_grant,

    // ------------------------------------------------------------------------
    // Pick to the slot register
    // ------------------------------------------------------------------------
    output wire             pick_valid,
    output reg  [      4:0] pick_op,
    output reg  [      3:0] pick_bank,
    output reg              pick_ap,
    output reg  [      7:0] pick_mra,
    output reg  [      7:0] pick_mrop,
    output reg  [IDX_W-1:0] pick_qidx,
    output wire             pick_maint,
    output reg  [      1:0] pick_mreq,
    output reg  [     15:0] pick_cmd,
    output reg  [     15:0] pick_bank_hot,
    output wire             pick_traffic_col,

    // ------------------------------------------------------------------------
    // Feedback to the heads
    // ------------------------------------------------------------------------
    output wire [15:0] s2_grant_head,
    output reg  [15:0] s2_rowchg
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mdc_defs.vh"
  `include "mdc_timing.vh"
  `include "mdc_slot_class.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NUM_REQ = MDC_NUM_MREQ;
  localparam BANKS_PER_GROUP = MDC_NUM_BANKS / MDC_NUM_BGS;
  localparam NUM_PAIRS = MDC_NUM_BANKS / 2;

  // ==========================================================================
  // Bank state after the slot command
  // ==========================================================================

  // Only traffic column commands carry auto-precharge
  wire slot_pre = slot_cmd[SC_PRE] || slot_cmd[SC_RDA] || slot_cmd[SC_WRA];
  wire slot_all = slot_cmd[SC_PREA] || slot_cmd[SC_REFAB] || slot_cmd[SC_SRE];
  wire slot_lp_enter = slot_cmd[SC_PDE] || slot_cmd[SC_SRE];
  wire slot_lp_exit = slot_cmd[SC_PDX] || slot_cmd[SC_SRX];
  wire lowpower = (sched_lowpower || slot_lp_enter) && !slot_lp_exit;

  reg [15:0] slot_act_bank;
  reg [15:0] slot_close_bank;
  integer n;
  always @(*) begin
    for (n = 0; n < MDC_NUM_BANKS; n = n + 1) begin
      slot_act_bank[n] = slot_cmd[SC_ACT] && slot_bank_hot[n];
      slot_close_bank[n] = slot_all || (slot_pre && slot_bank_hot[n]) ||
          (slot_cmd[SC_REFPB] && (slot_bank_hot[n%NUM_PAIRS] || slot_bank_hot[n%NUM_PAIRS+NUM_PAIRS]));
    end
  end

  // A bank that the slot command closes still counts as open for a refresh
  // or a power-state entry, which can delay one by a cycle and never makes
  // one early. A PRE needs the bank open after the slot command.
  wire [15:0] bank_closed = ~sched_bank_open & ~slot_act_bank;
  wire [15:0] bank_open_after = (sched_bank_open & ~slot_close_bank) | slot_act_bank;
  wire all_closed = &bank_closed;

  // ==========================================================================
  // Maintenance requests
  // ==========================================================================

  // A requester sees its grant in the slot register and changes its request
  // only after that cycle, so a request whose command is in the slot now is
  // stale and is not granted.
  reg [NUM_REQ-1:0] mreq_live;
  reg [NUM_REQ-1:0] mreq_ready;
  reg [NUM_REQ-1:0] mreq_timing;
  reg [15:0] force_banks;
  reg [15:0] req_bank_hot;
  reg [15:0] req_pair_hot;
  reg [4:0] req_op;
  integer r;

  always @(*) begin
    force_banks = 16'd0;
    for (r = 0; r < NUM_REQ; r = r + 1) begin
      mreq_live[r] = mreq_valid[r] && !slot_req[r];
      if (mreq_valid[r] && mreq_force[r]) force_banks = force_banks | mreq_banks[r*16+:16];
    end
  end

  // Bank state and the row-hit rule decide readiness, and the timing engine
  // only gates it at the end.
  always @(*) begin
    for (r = 0; r < NUM_REQ; r = r + 1) begin
      req_op = mreq_op[r*5+:5];
      for (n = 0; n < MDC_NUM_BANKS; n = n + 1) begin
        req_bank_hot[n] = (mreq_bank[r*4+:4] == n[3:0]);
        req_pair_hot[n] = (mreq_bank[r*4+:3] == n[2:0]);
      end
      case (req_op)
        MDC_OP_PRE: begin
          mreq_ready[r] = |(req_bank_hot & bank_open_after) &&
              (mreq_force[r] || !(|(req_bank_hot & s1_hitsum_a)));
          mreq_timing[r] = |(req_bank_hot & tm_pre_ok);
        end
        MDC_OP_PREA: begin
          mreq_ready[r]  = mreq_force[r] || !(|s1_hitsum_a);
          mreq_timing[r] = tm_prea_ok;
        end
        MDC_OP_REFAB: begin
          mreq_ready[r]  = all_closed;
          mreq_timing[r] = tm_refab_ok;
        end
        MDC_OP_REFPB: begin
          mreq_ready[r]  = !(|(req_pair_hot & ~bank_closed));
          mreq_timing[r] = |(req_bank_hot & tm_refpb_ok);
        end
        MDC_OP_MRW: begin
          mreq_ready[r]  = 1'b1;
          mreq_timing[r] = tm_mrw_ok;
        end
        MDC_OP_MRR: begin
          mreq_ready[r]  = !pif_rd_block;
          mreq_timing[r] = tm_mrr_ok;
        end
        MDC_OP_PDE: begin
          mreq_ready[r]  = all_closed;
          mreq_timing[r] = tm_pde_ok;
        end
        MDC_OP_SRE: begin
          mreq_ready[r]  = all_closed;
          mreq_timing[r] = tm_sre_ok;
        end
        MDC_OP_PDX: begin
          mreq_ready[r]  = 1'b1;
          mreq_timing[r] = tm_pdx_ok;
        end
        MDC_OP_SRX: begin
          mreq_ready[r]  = 1'b1;
          mreq_timing[r] = tm_srx_ok;
        end
        MDC_OP_ZQS: begin
          mreq_ready[r]  = 1'b1;
          mreq_timing[r] = tm_zqs_ok;
        end
        MDC_OP_ZQL: begin
          mreq_ready[r]  = 1'b1;
          mreq_timing[r] = tm_zql_ok;
        end
        default: begin
          mreq_ready[r]  = 1'b0;
          mreq_timing[r] = 1'b0;
        end
      endcase
      if ((req_op == MDC_OP_PDX) || (req_op == MDC_OP_SRX))
        mreq_ready[r] = mreq_ready[r] && lowpower;
      else mreq_ready[r] = mreq_ready[r] && !lowpower;
      mreq_ready[r] = mreq_ready[r] && mreq_live[r];
    end
  end

  // ==========================================================================
  // Heads
  // ==========================================================================

  wire traffic_on = init_done && !sched_hold && !lowpower;
  wire [15:0] head_ready;
  wire [15:0] head_timing;
  wire [15:0] head_is_col;
  wire [SC_SLOT_NUM-1:0] head_class[0:15];
  wire [15:0] head_cur = dir_write ? head_wr_eff_h : head_rd_eff_h;

  genvar b;
  generate
    for (b = 0; b < MDC_NUM_BANKS; b = b + 1) begin : g_head
      wire [4:0] op = head_op[b*5+:5];
      wire is_act = (op == MDC_OP_ACT);
      wire is_pre = (op == MDC_OP_PRE);
      wire is_rd = (op == MDC_OP_RD);
      wire is_wr = (op == MDC_OP_WR);
      wire is_mwr = (op == MDC_OP_MWR);
      wire is_col = is_rd || is_wr || is_mwr;
      wire in_class = head_cls_starve[b] || head_cls_urgent[b] || head_cls_col[b] ||
          head_cls_row_cur[b] || head_cls_row_other[b];
      wire state_ok = is_act ? bank_closed[b] : sched_bank_open[b];
      wire mask_ok = !(force_banks[b] && (is_act || is_col));
      // The block bit holds the dependency and the bar that the oldest
      // starved entry puts on the other direction (section 11.3)
      wire col_ok = !is_col || (!head_colblk[b] && !(is_rd && pif_rd_block));
      // Row-hit rule for a traffic PRE. A starved or urgent head is the only
      // head of its bank, so hits to the open row must not hold its PRE.
      wire pre_ok = !is_pre || head_starve_h[b] || head_urg_h[b] || !s1_hitsum_a[b];

      assign head_is_col[b] = is_col;
      assign head_class[b] = slot_class_of(op, head_ap_h[b]);
      assign head_ready[b] = head_usable[b] && in_class && traffic_on && state_ok &&
          mask_ok && col_ok && pre_ok;
      assign head_timing[b] = (is_act && tm_act_ok[b]) || (is_pre && tm_pre_ok[b]) ||
          (is_rd && tm_rd_ok[b]) || (is_wr && tm_wr_ok[b]) || (is_mwr && tm_mwr_ok[b]);
    end
  endgenerate

  // ==========================================================================
  // Bank groups
  // ==========================================================================

  // Group of the last column command, one-hot
  wire [MDC_NUM_BGS-1:0] slot_group;
  reg  [MDC_NUM_BGS-1:0] s2_col_group_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) s2_col_group_q <= {{(MDC_NUM_BGS - 1) {1'b0}}, 1'b1};
    else if (slot_traffic_col) s2_col_group_q <= slot_group;
  end

  wire [MDC_NUM_BGS-1:0] near_group = slot_traffic_col ? slot_group : s2_col_group_q;

  // A head counts as column work of its group from the moment its ACT has
  // issued, so a group whose row is still in tRCD is not opened twice.
  wire [15:0] head_col_work = head_usable & head_is_col & head_cur & ~head_depblk_h;
  wire [MDC_NUM_BGS-1:0] idle_group;
  genvar g;
  generate
    for (g = 0; g < MDC_NUM_BGS; g = g + 1) begin : g_group
      assign slot_group[g] = |slot_bank_hot[g*BANKS_PER_GROUP+:BANKS_PER_GROUP];
      assign idle_group[g] = !(|head_col_work[g*BANKS_PER_GROUP+:BANKS_PER_GROUP]);
    end
  endgenerate

  // ==========================================================================
  // Pick order
  // ==========================================================================

  // The heads arrive with their class and their order against each other set
  // up in the previous cycle. Two refinements inside a class depend on this
  // cycle and are applied here, between heads of different bank groups only.
  // In the column class a head outside the group of the last column command
  // goes first, and in the row class of the current direction a head whose
  // group has no column work goes first. Age decides otherwise.
  wire [15:0] head_hi = head_cls_starve | head_cls_urgent | head_cls_col;
  wire [15:0] head_first[0:15];

  genvar c;
  generate
    for (b = 0; b < MDC_NUM_BANKS; b = b + 1) begin : g_first
      for (c = 0; c < MDC_NUM_BANKS; c = c + 1) begin : g_other
        localparam GROUP_B = b / BANKS_PER_GROUP;
        localparam GROUP_C = c / BANKS_PER_GROUP;
        if (GROUP_B == GROUP_C) begin : g_same
          wire unused_older = head_older[b*16+c];
          assign head_first[b][c] = head_before[b*16+c];
        end else begin : g_apart
          wire both_col = head_cls_col[b] && head_cls_col[c] && !cfg_bank16;
          wire both_row = head_cls_row_cur[b] && head_cls_row_cur[c] && !cfg_bank16;
          wire older = head_older[b*16+c];
          wire far_first = near_group[GROUP_C] || (!near_group[GROUP_B] && older);
          wire idle_first = (idle_group[GROUP_B] && !idle_group[GROUP_C]) ||
              ((idle_group[GROUP_B] == idle_group[GROUP_C]) && older);
          assign head_first[b][c] = both_col ? far_first :
              (both_row ? idle_first : head_before[b*16+c]);
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Grants
  // ==========================================================================

  // Legality enters last: a candidate is granted when no other candidate
  // that goes before it is legal. A maintenance request at its deadline goes
  // before every head, one that is not goes after the starved, urgent and
  // column heads, and requesters of one kind go in index order.
  wire [15:0] head_cand = head_ready & head_timing;
  wire [NUM_REQ-1:0] mreq_cand = mreq_ready & mreq_timing;
  wire [NUM_REQ-1:0] mreq_cand_forced = mreq_cand & mreq_force;
  wire [NUM_REQ-1:0] mreq_cand_free = mreq_cand & ~mreq_force;
  wire any_forced = |mreq_cand_forced;
  wire any_free = |mreq_cand_free;
  wire any_hi = |(head_cand & head_hi);

  generate
    for (b = 0; b < MDC_NUM_BANKS; b = b + 1) begin : g_grant_head
      wire [15:0] ahead;
      for (c = 0; c < MDC_NUM_BANKS; c = c + 1) begin : g_other
        assign ahead[c] = head_first[c][b];
      end
      assign s2_grant_head[b] = head_cand[b] && !(|(head_cand & ahead)) && !any_forced &&
          !(any_free && !head_hi[b]);
    end
  endgenerate

  // Lowest requester first
  function automatic [NUM_REQ-1:0] first_req(input [NUM_REQ-1:0] set);
    first_req = set & ~{set[NUM_REQ-2:0] |{set[NUM_REQ-3:0], 1'b0} |{set[0], 2'b0}, 1'b0};
  endfunction

  wire [NUM_REQ-1:0] first_forced = first_req(mreq_cand_forced);
  wire [NUM_REQ-1:0] first_free = first_req(mreq_cand_free);

  assign mreq_grant = first_forced | ({NUM_REQ{!any_forced && !any_hi}} & first_free);

  // ==========================================================================
  // Pick fields
  // ==========================================================================

  assign pick_maint = |mreq_grant;
  assign pick_valid = (|head_cand) || (|mreq_cand);

  // The one-hot classes and bank of every candidate are formed ahead of the
  // grants, so the slot register takes them through the same AND-OR as the
  // encoded fields.
  reg [SC_SLOT_NUM-1:0] req_class[0:NUM_REQ-1];
  reg [MDC_NUM_BANKS-1:0] req_bank_onehot[0:NUM_REQ-1];
  integer k;
  integer j;
  always @(*) begin
    for (k = 0; k < NUM_REQ; k = k + 1) begin
      req_class[k] = slot_class_of(mreq_op[k*5+:5], 1'b0);
      for (j = 0; j < MDC_NUM_BANKS; j = j + 1)
      req_bank_onehot[k][j] = (mreq_bank[k*4+:4] == j[3:0]);
    end
  end

  always @(*) begin
    pick_op       = MDC_OP_NOP;
    pick_bank     = 4'd0;
    pick_ap       = 1'b0;
    pick_mra      = 8'd0;
    pick_mrop     = 8'd0;
    pick_qidx     = {IDX_W{1'b0}};
    pick_mreq     = 2'd0;
    pick_cmd      = {SC_SLOT_NUM{1'b0}};
    pick_bank_hot = s2_grant_head;
    for (k = 0; k < MDC_NUM_BANKS; k = k + 1) begin
      if (s2_grant_head[k]) begin
        pick_op   = pick_op | head_op[k*5+:5];
        pick_bank = pick_bank | k[3:0];
        pick_ap   = pick_ap | (head_ap_h[k] & head_is_col[k]);
        pick_qidx = pick_qidx | head_idx[k*IDX_W+:IDX_W];
        pick_cmd  = pick_cmd | head_class[k];
      end
    end
    for (k = 0; k < NUM_REQ; k = k + 1) begin
      if (mreq_grant[k]) begin
        pick_op       = pick_op | mreq_op[k*5+:5];
        pick_bank     = pick_bank | mreq_bank[k*4+:4];
        pick_mra      = pick_mra | mreq_mra[k*8+:8];
        pick_mrop     = pick_mrop | mreq_mrop[k*8+:8];
        pick_mreq     = pick_mreq | k[1:0];
        pick_cmd      = pick_cmd | req_class[k];
        pick_bank_hot = pick_bank_hot | req_bank_onehot[k];
      end
    end
  end

  assign pick_traffic_col = |(s2_grant_head & head_is_col);

  // ==========================================================================
  // Banks whose row state this pick changes
  // ==========================================================================

  // The banks each request would close are decoded ahead of its grant
  reg [NUM_REQ*16-1:0] mreq_closes;
  integer q;
  integer m;
  always @(*) begin
    for (q = 0; q < NUM_REQ; q = q + 1) begin
      for (m = 0; m < MDC_NUM_BANKS; m = m + 1) begin
        case (mreq_op[q*5+:5])
          MDC_OP_PRE: mreq_closes[q*16+m] = (mreq_bank[q*4+:4] == m[3:0]);
          MDC_OP_REFPB: mreq_closes[q*16+m] = (mreq_bank[q*4+:3] == m[2:0]);
          MDC_OP_PREA, MDC_OP_REFAB, MDC_OP_SRE: mreq_closes[q*16+m] = 1'b1;
          default: mreq_closes[q*16+m] = 1'b0;
        endcase
      end
    end
  end

  always @(*) begin
    s2_rowchg = s2_grant_head & (~head_is_col | head_ap_h);
    for (q = 0; q < NUM_REQ; q = q + 1) begin
      s2_rowchg = s2_rowchg | ({16{mreq_grant[q]}} & mreq_closes[q*16+:16]);
    end
  end

endmodule
