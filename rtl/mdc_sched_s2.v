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
    input wire        slot_valid,
    input wire [ 4:0] slot_op,
    input wire [ 3:0] slot_bank,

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

    // ------------------------------------------------------------------------
    // Feedback to the heads
    // ------------------------------------------------------------------------
    output wire [15:0] s2_grant_head,
    output reg  [15:0] s2_rowchg
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mdc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NUM_REQ = MDC_NUM_MREQ;

  // ==========================================================================
  // Bank state including the slot command
  // ==========================================================================

  wire slot_act = slot_valid && (slot_op == MDC_OP_ACT);
  wire slot_lp_enter = slot_valid && ((slot_op == MDC_OP_PDE) || (slot_op == MDC_OP_SRE));
  wire slot_lp_exit = slot_valid && ((slot_op == MDC_OP_PDX) || (slot_op == MDC_OP_SRX));
  wire lowpower = (sched_lowpower || slot_lp_enter) && !slot_lp_exit;

  reg [15:0] slot_act_bank;
  integer n;
  always @(*) begin
    for (n = 0; n < MDC_NUM_BANKS; n = n + 1) slot_act_bank[n] = slot_act && (slot_bank == n[3:0]);
  end

  // A PRE in the slot register still shows its bank open for one cycle. That
  // can only delay a refresh or a power-state entry, never make one early.
  wire [15:0] bank_closed = ~sched_bank_open & ~slot_act_bank;
  wire all_closed = &bank_closed;

  // ==========================================================================
  // Maintenance legality
  // ==========================================================================

  reg [NUM_REQ-1:0] mreq_legal;
  reg [15:0] force_banks;
  integer r;
  integer f;
  always @(*) begin
    force_banks = 16'd0;
    for (f = 0; f < NUM_REQ; f = f + 1) begin
      if (mreq_valid[f] && mreq_force[f]) force_banks = force_banks | mreq_banks[f*16+:16];
    end
  end

  always @(*) begin
    for (r = 0; r < NUM_REQ; r = r + 1) begin
      case (mreq_op[r*5+:5])
        MDC_OP_PRE:
        mreq_legal[r] = tm_pre_ok[mreq_bank[r*4+:4]] &&
            (mreq_force[r] || !s1_hitsum_a[mreq_bank[r*4+:4]]);
        MDC_OP_PREA: mreq_legal[r] = tm_prea_ok && (mreq_force[r] || !(|s1_hitsum_a));
        MDC_OP_REFAB: mreq_legal[r] = tm_refab_ok && all_closed;
        MDC_OP_REFPB:
        mreq_legal[r] = tm_refpb_ok[mreq_bank[r*4+:4]] &&
            bank_closed[{1'b0, mreq_bank[r*4+:3]}] && bank_closed[{1'b1, mreq_bank[r*4+:3]}];
        MDC_OP_MRW: mreq_legal[r] = tm_mrw_ok;
        MDC_OP_MRR: mreq_legal[r] = tm_mrr_ok && !pif_rd_block;
        MDC_OP_PDE: mreq_legal[r] = tm_pde_ok && all_closed;
        MDC_OP_SRE: mreq_legal[r] = tm_sre_ok && all_closed;
        MDC_OP_ZQS: mreq_legal[r] = tm_zqs_ok;
        MDC_OP_ZQL: mreq_legal[r] = tm_zql_ok;
        default: mreq_legal[r] = 1'b0;
      endcase
      if (mreq_op[r*5+:5] == MDC_OP_PDX) mreq_legal[r] = tm_pdx_ok && lowpower;
      else if (mreq_op[r*5+:5] == MDC_OP_SRX) mreq_legal[r] = tm_srx_ok && lowpower;
      else if (lowpower) mreq_legal[r] = 1'b0;
      mreq_legal[r] = mreq_legal[r] && mreq_valid[r];
    end
  end

  wire [NUM_REQ-1:0] mreq_forced = mreq_legal & mreq_force;
  wire [NUM_REQ-1:0] mreq_free = mreq_legal & ~mreq_force;

  // ==========================================================================
  // Head legality and classes
  // ==========================================================================

  wire traffic_on = init_done && !sched_hold && !lowpower;
  wire [15:0] head_legal;
  wire [15:0] head_is_col;
  wire [15:0] head_cur = dir_write ? head_wr_eff_h : head_rd_eff_h;

  genvar b;
  generate
    for (b = 0; b < MDC_NUM_BANKS; b = b + 1) begin : g_legal
      wire [4:0] op = head_op[b*5+:5];
      wire is_act = (op == MDC_OP_ACT);
      wire is_pre = (op == MDC_OP_PRE);
      wire is_rd = (op == MDC_OP_RD);
      wire is_wr = (op == MDC_OP_WR);
      wire is_mwr = (op == MDC_OP_MWR);
      wire is_col = is_rd || is_wr || is_mwr;
      wire timing_ok = (is_act && tm_act_ok[b]) || (is_pre && tm_pre_ok[b]) ||
          (is_rd && tm_rd_ok[b]) || (is_wr && tm_wr_ok[b]) || (is_mwr && tm_mwr_ok[b]);
      wire state_ok = is_act ? bank_closed[b] : sched_bank_open[b];
      wire mask_ok = !(force_banks[b] && (is_act || is_col));
      wire col_ok = !is_col || (!head_depblk_h[b] && !(is_rd && pif_rd_block));
      // Row-hit rule for a traffic PRE
      wire pre_ok = !is_pre || head_starve_h[b] || !s1_hitsum_a[b];

      assign head_is_col[b] = is_col;
      assign head_legal[b] = head_usable[b] && traffic_on && timing_ok && state_ok &&
          mask_ok && col_ok && pre_ok;
    end
  endgenerate

  // ==========================================================================
  // Bank groups
  // ==========================================================================

  wire slot_is_col = slot_valid &&
      ((slot_op == MDC_OP_RD) || (slot_op == MDC_OP_WR) || (slot_op == MDC_OP_MWR));
  reg [MDC_BG_W-1:0] s2_col_group_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) s2_col_group_q <= {MDC_BG_W{1'b0}};
    else if (slot_is_col) s2_col_group_q <= slot_bank[MDC_BANK_W-1-:MDC_BG_W];
  end

  wire [MDC_BG_W-1:0] last_col_group = slot_is_col ? slot_bank[MDC_BANK_W-1-:MDC_BG_W] :
      s2_col_group_q;

  // A head counts as column work of its group from the moment its ACT has
  // issued, so a group whose row is still in tRCD is not opened twice.
  wire [15:0] head_col_work = head_usable & head_is_col & head_cur & ~head_depblk_h;
  wire [15:0] near_group;
  wire [15:0] idle_group;
  genvar g;
  generate
    for (g = 0; g < MDC_NUM_BGS; g = g + 1) begin : g_group
      localparam [MDC_BG_W-1:0] GROUP_ID = g;
      localparam BANKS = MDC_NUM_BANKS / MDC_NUM_BGS;
      assign near_group[g*BANKS+:BANKS] = {BANKS{!cfg_bank16 && (last_col_group == GROUP_ID)}};
      assign idle_group[g*BANKS+:BANKS] = {BANKS{!cfg_bank16 && !(|head_col_work[g*BANKS+:BANKS])}};
    end
  endgenerate

  // ==========================================================================
  // Classes
  // ==========================================================================

  wire [15:0] class_starve = head_legal & head_starve_h;
  wire [15:0] class_urgent = head_legal & head_is_col & head_urg_h;
  wire [15:0] class_col_all = head_legal & head_is_col & head_cur;
  wire [15:0] class_row_all = head_legal & ~head_is_col & head_cur;
  wire [15:0] class_row_other = head_legal & ~head_is_col & ~head_cur;

  // Column commands to another group than the last one go first, and row
  // commands that open a group without column work go first.
  wire [15:0] col_far = class_col_all & ~near_group;
  wire [15:0] row_idle = class_row_all & idle_group;

  // ==========================================================================
  // Oldest head of every class
  // ==========================================================================

  // Each class finds its oldest head in parallel with the class priority,
  // and the priority only steers the finished grants. Choosing the class
  // first and the oldest head second put both in series on the pick path.
  localparam NUM_SETS = 7;
  localparam SET_STARVE = 0;
  localparam SET_URGENT = 1;
  localparam SET_COL_FAR = 2;
  localparam SET_COL_ALL = 3;
  localparam SET_ROW_IDLE = 4;
  localparam SET_ROW_ALL = 5;
  localparam SET_ROW_OTHER = 6;

  wire [15:0] set_heads [0:NUM_SETS-1];
  wire [15:0] set_oldest[0:NUM_SETS-1];

  assign set_heads[SET_STARVE] = class_starve;
  assign set_heads[SET_URGENT] = class_urgent;
  assign set_heads[SET_COL_FAR] = col_far;
  assign set_heads[SET_COL_ALL] = class_col_all;
  assign set_heads[SET_ROW_IDLE] = row_idle;
  assign set_heads[SET_ROW_ALL] = class_row_all;
  assign set_heads[SET_ROW_OTHER] = class_row_other;

  genvar s;
  generate
    for (s = 0; s < NUM_SETS; s = s + 1) begin : g_set
      for (b = 0; b < MDC_NUM_BANKS; b = b + 1) begin : g_oldest
        assign set_oldest[s][b] = set_heads[s][b] && &(~set_heads[s] | head_older[b*16+:16]);
      end
    end
  endgenerate

  // ==========================================================================
  // Class priority
  // ==========================================================================

  // A narrowed class is never larger than its whole class, so the whole
  // class alone says whether the class is empty.
  wire any_starve = |class_starve;
  wire any_urgent = |class_urgent;
  wire any_col = |class_col_all;
  wire any_row_cur = |class_row_all;
  wire any_row_other = |class_row_other;
  wire any_col_far = |col_far;
  wire any_row_idle = |row_idle;

  wire take_forced = |mreq_forced;
  wire take_starve = !take_forced && any_starve;
  wire take_urgent = !take_forced && !any_starve && any_urgent;
  wire take_col = !take_forced && !any_starve && !any_urgent && any_col;
  wire columns_idle = !take_forced && !any_starve && !any_urgent && !any_col;
  wire take_free = columns_idle && |mreq_free;
  wire take_row_cur = columns_idle && !take_free && any_row_cur;
  wire take_row_other = columns_idle && !take_free && !any_row_cur && any_row_other;

  assign s2_grant_head = ({16{take_starve}} & set_oldest[SET_STARVE]) |
      ({16{take_urgent}} & set_oldest[SET_URGENT]) |
      ({16{take_col && any_col_far}} & set_oldest[SET_COL_FAR]) |
      ({16{take_col && !any_col_far}} & set_oldest[SET_COL_ALL]) |
      ({16{take_row_cur && any_row_idle}} & set_oldest[SET_ROW_IDLE]) |
      ({16{take_row_cur && !any_row_idle}} & set_oldest[SET_ROW_ALL]) |
      ({16{take_row_other}} & set_oldest[SET_ROW_OTHER]);

  // Lowest requester first, found for both kinds before the choice of kind
  function automatic [NUM_REQ-1:0] first_req(input [NUM_REQ-1:0] set);
    first_req = set & ~{set[NUM_REQ-2:0] |{set[NUM_REQ-3:0], 1'b0} |{set[0], 2'b0}, 1'b0};
  endfunction

  assign mreq_grant = first_req(mreq_forced) | ({NUM_REQ{take_free}} & first_req(mreq_free));

  // ==========================================================================
  // Pick fields
  // ==========================================================================

  // Every taken class is non-empty, so the take terms alone say whether
  // anything is picked, without the grant vectors.
  assign pick_maint = take_forced || take_free;
  assign pick_valid = pick_maint || take_starve || take_urgent || take_col || take_row_cur ||
      take_row_other;

  integer k;
  always @(*) begin
    pick_op   = MDC_OP_NOP;
    pick_bank = 4'd0;
    pick_ap   = 1'b0;
    pick_mra  = 8'd0;
    pick_mrop = 8'd0;
    pick_qidx = {IDX_W{1'b0}};
    pick_mreq = 2'd0;
    for (k = 0; k < MDC_NUM_BANKS; k = k + 1) begin
      if (s2_grant_head[k]) begin
        pick_op   = pick_op | head_op[k*5+:5];
        pick_bank = pick_bank | k[3:0];
        pick_ap   = pick_ap | (head_ap_h[k] & head_is_col[k]);
        pick_qidx = pick_qidx | head_idx[k*IDX_W+:IDX_W];
      end
    end
    for (k = 0; k < NUM_REQ; k = k + 1) begin
      if (mreq_grant[k]) begin
        pick_op   = pick_op | mreq_op[k*5+:5];
        pick_bank = pick_bank | mreq_bank[k*4+:4];
        pick_mra  = pick_mra | mreq_mra[k*8+:8];
        pick_mrop = pick_mrop | mreq_mrop[k*8+:8];
        pick_mreq = pick_mreq | k[1:0];
      end
    end
  end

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
