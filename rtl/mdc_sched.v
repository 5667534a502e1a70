// ============================================================================
// mdc_sched.v : two-stage channel command scheduler
// ============================================================================

module mdc_sched #(
    parameter DEPTH = 48,
    parameter IDX_W = 6
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Configuration and control
    // ------------------------------------------------------------------------
    input wire [31:0] cfg_ctrl,
    input wire [31:0] cfg_sched0,
    input wire [31:0] cfg_sched1,
    input wire        tset_swap,
    input wire        init_done,
    input wire        sched_hold,
    input wire        pif_rd_block,
    input wire        pwr_entry_drop,

    // ------------------------------------------------------------------------
    // Queue entries
    // ------------------------------------------------------------------------
    input wire [      DEPTH-1:0] txq_ready,
    input wire [      DEPTH-1:0] txq_write,
    input wire [      DEPTH-1:0] txq_masked,
    input wire [      DEPTH-1:0] txq_hit,
    input wire [      DEPTH-1:0] txq_bopen,
    input wire [      DEPTH-1:0] txq_depblk,
    input wire [      DEPTH-1:0] txq_rd_eff,
    input wire [      DEPTH-1:0] txq_wr_eff,
    input wire [      DEPTH-1:0] txq_starve_eff,
    input wire [      DEPTH-1:0] txq_urg_eff,
    input wire [      DEPTH-1:0] txq_mate,
    input wire [    DEPTH*4-1:0] txq_bank,
    input wire [   DEPTH*16-1:0] txq_row,
    input wire [    DEPTH*6-1:0] txq_col,
    input wire [    DEPTH*2-1:0] txq_port,
    input wire [    DEPTH*7-1:0] txq_bslot,
    input wire [   DEPTH*16-1:0] txq_age,
    input wire [DEPTH*DEPTH-1:0] txq_older,
    input wire [            6:0] txq_wcount,
    input wire                   txq_wr_starved,
    input wire                   txq_urg_wait,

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
    // Maintenance requests, requester r at [r*W +: W]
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
    // Pick of this cycle, for the refresh engine
    // ------------------------------------------------------------------------
    output wire       pick_valid,
    output wire [4:0] pick_op,
    output wire [3:0] pick_bank,
    output wire       pick_ap,
    output wire       pick_maint,

    // ------------------------------------------------------------------------
    // Command slot
    // ------------------------------------------------------------------------
    output wire             slot_valid,
    output reg  [      4:0] slot_op,
    output reg  [      3:0] slot_bank,
    output wire [     15:0] slot_row,
    output wire [      5:0] slot_col,
    output reg              slot_ap,
    output reg  [      7:0] slot_mra,
    output reg  [      7:0] slot_mrop,
    output reg  [IDX_W-1:0] slot_qidx,
    output wire [      1:0] slot_port,
    output wire [      6:0] slot_bslot,
    output reg              slot_maint,
    output reg  [      1:0] slot_mreq,
    output wire [     15:0] slot_cmd,
    output wire [     15:0] slot_bank_hot,
    output wire [   4*16-1:0] slot_cmd_group,
    output wire [   4*16-1:0] slot_bank_hot_group,

    // ------------------------------------------------------------------------
    // Command slot copies for the queue and the maintenance requesters
    // ------------------------------------------------------------------------
    output wire             slot_valid_txq,
    output reg  [      4:0] slot_op_txq,
    output reg  [      3:0] slot_bank_txq,
    output reg              slot_ap_txq,
    output reg              slot_maint_txq,
    output wire             slot_valid_req,
    output reg  [      4:0] slot_op_req,
    output reg  [      3:0] slot_bank_req,
    output reg              slot_ap_req,
    output reg              slot_maint_req,
    output reg  [      1:0] slot_mreq_req,

    // ------------------------------------------------------------------------
    // Status
    // ------------------------------------------------------------------------
    output wire [ 15:0] sched_bank_open,
    output wire [255:0] sched_bank_row,
    output wire         sched_dir_write,
    output wire         sched_turn
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mdc_defs.vh"
  `include "mdc_regmap.vh"
  `include "mdc_timing.vh"
  /* verilator lint_on UNUSEDPARAM */

  // The scheduler keeps no timing state. The bank organization only decides
  // whether the pick spreads column commands over bank groups.
  wire unused_inputs = &{1'b0, cfg_ctrl[31:CTRL_BANK16+1], cfg_ctrl[CTRL_BANK16-1:0],
                         cfg_sched1[31:2], tset_swap};

  localparam MREQ_ID_W = 2;
  localparam NUM_REQ = MDC_NUM_MREQ;
  localparam MREQ_POWER = MDC_MREQ_POWER;
  localparam [SC_SLOT_NUM-1:0] SLOT_ENTRY_CLASSES =
      (1 << SC_PREA) | (1 << SC_PDE) | (1 << SC_SRE);

  wire [1:0] cfg_page = cfg_sched1[SCHED_PAGE_LSB+:2];

  // Slot copies read inside the scheduler
  wire [SC_SLOT_NUM-1:0] slot_cmd_pick;
  reg [MDC_NUM_BANKS-1:0] slot_bank_pick;
  reg slot_col_s1;
  reg [IDX_W-1:0] slot_qidx_s1;

  // ==========================================================================
  // Bank table and batch direction
  // ==========================================================================

  wire sched_lowpower;
  wire sched_dir_next;
  wire head_first_rd;
  wire head_first_wr;

  mdc_sched_bank u_bank (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot_cmd       (slot_cmd_pick),
      .slot_bank_hot  (slot_bank_pick),
      .slot_row       (slot_row),
      .sched_bank_open(sched_bank_open),
      .sched_bank_row (sched_bank_row),
      .sched_lowpower (sched_lowpower)
  );

  mdc_sched_batch #(
      .DEPTH(DEPTH)
  ) u_batch (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_sched0     (cfg_sched0),
      .txq_ready      (txq_ready),
      .txq_depblk     (txq_depblk),
      .txq_rd_eff     (txq_rd_eff),
      .txq_wr_eff     (txq_wr_eff),
      .txq_wcount     (txq_wcount),
      .txq_wr_starved (txq_wr_starved),
      .txq_urg_wait   (txq_urg_wait),
      .first_rd       (head_first_rd),
      .first_wr       (head_first_wr),
      .slot_col       (slot_col_s1),
      .sched_dir_write(sched_dir_write),
      .sched_dir_next (sched_dir_next),
      .sched_turn     (sched_turn)
  );

  // ==========================================================================
  // First stage
  // ==========================================================================

  wire [        15:0] s1_valid_b;
  wire [16*IDX_W-1:0] s1_idx_b;
  wire [        15:0] s1_hit_b;
  wire [        15:0] s1_bopen_b;
  wire [        15:0] s1_ap_b;
  wire [        15:0] s1_write_b;
  wire [        15:0] s1_masked_b;
  wire [        15:0] s1_starve_b;
  wire [        15:0] s1_urg_b;
  wire [        15:0] s1_rd_eff_b;
  wire [        15:0] s1_wr_eff_b;
  wire [        15:0] s1_depblk_b;
  wire [   16*16-1:0] s1_age_b;
  wire [    16*3-1:0] s1_rank_b;
  wire [        15:0] s1_hitsum_a;

  mdc_sched_s1 #(
      .DEPTH(DEPTH),
      .IDX_W(IDX_W)
  ) u_s1 (
      .clk           (clk),
      .rst_n         (rst_n),
      .dir_write     (sched_dir_write),
      .dir_write_next(sched_dir_next),
      .cfg_page      (cfg_page),
      .slot_col      (slot_col_s1),
      .slot_qidx     (slot_qidx_s1),
      .txq_ready     (txq_ready),
      .txq_write     (txq_write),
      .txq_masked    (txq_masked),
      .txq_hit       (txq_hit),
      .txq_bopen     (txq_bopen),
      .txq_depblk    (txq_depblk),
      .txq_rd_eff    (txq_rd_eff),
      .txq_wr_eff    (txq_wr_eff),
      .txq_starve_eff(txq_starve_eff),
      .txq_urg_eff   (txq_urg_eff),
      .txq_mate      (txq_mate),
      .txq_bank      (txq_bank),
      .txq_age       (txq_age),
      .txq_older     (txq_older),
      .s1_valid_b    (s1_valid_b),
      .s1_idx_b      (s1_idx_b),
      .s1_hit_b      (s1_hit_b),
      .s1_bopen_b    (s1_bopen_b),
      .s1_ap_b       (s1_ap_b),
      .s1_write_b    (s1_write_b),
      .s1_masked_b   (s1_masked_b),
      .s1_starve_b   (s1_starve_b),
      .s1_urg_b      (s1_urg_b),
      .s1_rd_eff_b   (s1_rd_eff_b),
      .s1_wr_eff_b   (s1_wr_eff_b),
      .s1_depblk_b   (s1_depblk_b),
      .s1_age_b      (s1_age_b),
      .s1_rank_b     (s1_rank_b),
      .s1_hitsum_a   (s1_hitsum_a)
  );

  // ==========================================================================
  // Heads
  // ==========================================================================

  wire [        15:0] head_usable;
  wire [16*IDX_W-1:0] head_idx;
  wire [    16*5-1:0] head_op;
  wire [        15:0] head_ap_h;
  wire [        15:0] head_starve_h;
  wire [        15:0] head_urg_h;
  wire [        15:0] head_rd_eff_h;
  wire [        15:0] head_wr_eff_h;
  wire [        15:0] head_depblk_h;
  wire [   16*16-1:0] head_older;
  wire [   16*16-1:0] head_before;
  wire [        15:0] head_cls_starve;
  wire [        15:0] head_cls_urgent;
  wire [        15:0] head_cls_col;
  wire [        15:0] head_cls_row_cur;
  wire [        15:0] head_cls_row_other;
  wire [        15:0] s2_grant_head;
  wire [        15:0] s2_rowchg;
  wire [        15:0] head_colblk;

  mdc_sched_head #(
      .IDX_W(IDX_W)
  ) u_head (
      .clk               (clk),
      .rst_n             (rst_n),
      .s1_valid_b        (s1_valid_b),
      .s1_idx_b          (s1_idx_b),
      .s1_hit_b          (s1_hit_b),
      .s1_bopen_b        (s1_bopen_b),
      .s1_ap_b           (s1_ap_b),
      .s1_write_b        (s1_write_b),
      .s1_masked_b       (s1_masked_b),
      .s1_starve_b       (s1_starve_b),
      .s1_urg_b          (s1_urg_b),
      .s1_rd_eff_b       (s1_rd_eff_b),
      .s1_wr_eff_b       (s1_wr_eff_b),
      .s1_depblk_b       (s1_depblk_b),
      .s1_age_b          (s1_age_b),
      .s1_rank_b         (s1_rank_b),
      .dir_write_next    (sched_dir_next),
      .s2_grant_head     (s2_grant_head),
      .s2_rowchg         (s2_rowchg),
      .head_usable       (head_usable),
      .head_idx          (head_idx),
      .head_op           (head_op),
      .head_ap_h         (head_ap_h),
      .head_starve_h     (head_starve_h),
      .head_urg_h        (head_urg_h),
      .head_rd_eff_h     (head_rd_eff_h),
      .head_wr_eff_h     (head_wr_eff_h),
      .head_depblk_h     (head_depblk_h),
      .head_older        (head_older),
      .head_before       (head_before),
      .head_cls_starve   (head_cls_starve),
      .head_cls_urgent   (head_cls_urgent),
      .head_cls_col      (head_cls_col),
      .head_cls_row_cur  (head_cls_row_cur),
      .head_cls_row_other(head_cls_row_other),
      .head_first_rd     (head_first_rd),
      .head_first_wr     (head_first_wr),
      .head_colblk       (head_colblk)
  );

  // ==========================================================================
  // Second stage
  // ==========================================================================

  wire [      7:0] pick_mra;
  wire [      7:0] pick_mrop;
  wire [IDX_W-1:0] pick_qidx;
  wire [      1:0] pick_mreq;
  wire [     15:0] pick_cmd;
  wire [     15:0] pick_bank_hot;
  wire             pick_traffic_col;
  wire [      3:0] slot_req;
  reg              slot_traffic_col_q;
  reg              slot_power_phy_q;
  reg              slot_valid_txq_q;
  reg              slot_power_txq_q;
  reg              slot_valid_req_q;
  reg              slot_power_req_q;

  mdc_sched_s2 #(
      .IDX_W(IDX_W)
  ) u_s2 (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_bank16        (cfg_ctrl[CTRL_BANK16]),
      .init_done         (init_done),
      .sched_hold        (sched_hold),
      .pif_rd_block      (pif_rd_block),
      .dir_write         (sched_dir_write),
      .sched_lowpower    (sched_lowpower),
      .sched_bank_open   (sched_bank_open),
      .s1_hitsum_a       (s1_hitsum_a),
      .slot_cmd          (slot_cmd_pick),
      .slot_bank_hot     (slot_bank_pick),
      .slot_req          (slot_req),
      .slot_traffic_col  (slot_traffic_col_q),
      .head_usable       (head_usable),
      .head_idx          (head_idx),
      .head_op           (head_op),
      .head_ap_h         (head_ap_h),
      .head_starve_h     (head_starve_h),
      .head_urg_h        (head_urg_h),
      .head_rd_eff_h     (head_rd_eff_h),
      .head_wr_eff_h     (head_wr_eff_h),
      .head_depblk_h     (head_depblk_h),
      .head_older        (head_older),
      .head_before       (head_before),
      .head_cls_starve   (head_cls_starve),
      .head_cls_urgent   (head_cls_urgent),
      .head_cls_col      (head_cls_col),
      .head_cls_row_cur  (head_cls_row_cur),
      .head_cls_row_other(head_cls_row_other),
      .head_colblk       (head_colblk),
      .tm_act_ok         (tm_act_ok),
      .tm_rd_ok          (tm_rd_ok),
      .tm_wr_ok          (tm_wr_ok),
      .tm_mwr_ok         (tm_mwr_ok),
      .tm_pre_ok         (tm_pre_ok),
      .tm_refpb_ok       (tm_refpb_ok),
      .tm_prea_ok        (tm_prea_ok),
      .tm_refab_ok       (tm_refab_ok),
      .tm_mrw_ok         (tm_mrw_ok),
      .tm_mrr_ok         (tm_mrr_ok),
      .tm_pde_ok         (tm_pde_ok),
      .tm_pdx_ok         (tm_pdx_ok),
      .tm_sre_ok         (tm_sre_ok),
      .tm_srx_ok         (tm_srx_ok),
      .tm_zqs_ok         (tm_zqs_ok),
      .tm_zql_ok         (tm_zql_ok),
      .mreq_valid        (mreq_valid),
      .mreq_op           (mreq_op),
      .mreq_bank         (mreq_bank),
      .mreq_mra          (mreq_mra),
      .mreq_mrop         (mreq_mrop),
      .mreq_force        (mreq_force),
      .mreq_banks        (mreq_banks),
      .mreq_grant        (mreq_grant),
      .pick_valid        (pick_valid),
      .pick_op           (pick_op),
      .pick_bank         (pick_bank),
      .pick_ap           (pick_ap),
      .pick_mra          (pick_mra),
      .pick_mrop         (pick_mrop),
      .pick_qidx         (pick_qidx),
      .pick_maint        (pick_maint),
      .pick_mreq         (pick_mreq),
      .pick_cmd          (pick_cmd),
      .pick_bank_hot     (pick_bank_hot),
      .pick_traffic_col  (pick_traffic_col),
      .s2_grant_head     (s2_grant_head),
      .s2_rowchg         (s2_rowchg)
  );

  // ==========================================================================
  // Command slot register
  // ==========================================================================

  // The pick path ends here, so it runs from register to register inside the
  // scheduler. Every field loads in every cycle, with no enable on the late
  // pick. Each one is the AND-OR of the grants and the candidates' own
  // values, so with nothing picked the opcode is NOP and every other field
  // is zero, and the grant is the last input of the path. Beside the
  // encoded fields the register holds the command classes, the bank and the
  // granted requester in one-hot form, taken from the grants, so that no
  // consumer on the pick loop decodes the opcode again.
  //
  // Every consumer group has its own copy, so that no slot flop drives the
  // whole channel. The copies have equal inputs, and synthesis merges equal
  // flops unless they are kept.
  reg slot_valid_q;
  reg [SC_SLOT_NUM-1:0] slot_cmd_q;
  reg [NUM_REQ-1:0] slot_req_q;

  // Encoded fields for the PHY interface unit
  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= 1'b0;
      slot_op    <= MDC_OP_NOP;
      slot_bank  <= {MDC_BANK_W{1'b0}};
      slot_ap    <= 1'b0;
      slot_mra   <= {MDC_MRA_W{1'b0}};
      slot_mrop  <= {MDC_MROP_W{1'b0}};
      slot_qidx  <= {IDX_W{1'b0}};
      slot_maint <= 1'b0;
      slot_mreq  <= {MREQ_ID_W{1'b0}};
      slot_power_phy_q <= 1'b0;
    end else begin
      slot_valid_q <= pick_valid;
      slot_op <= pick_op;
      slot_bank <= pick_bank;
      slot_ap <= pick_ap;
      slot_mra <= pick_mra;
      slot_mrop <= pick_mrop;
      slot_qidx <= pick_qidx;
      slot_maint <= pick_maint;
      slot_mreq <= pick_mreq;
      slot_power_phy_q <= mreq_grant[MREQ_POWER];
    end
  end

  // Encoded fields for the queue
  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_txq_q <= 1'b0;
      slot_op_txq      <= MDC_OP_NOP;
      slot_bank_txq    <= {MDC_BANK_W{1'b0}};
      slot_ap_txq      <= 1'b0;
      slot_maint_txq   <= 1'b0;
      slot_power_txq_q <= 1'b0;
    end else begin
      slot_valid_txq_q <= pick_valid;
      slot_op_txq <= pick_op;
      slot_bank_txq <= pick_bank;
      slot_ap_txq <= pick_ap;
      slot_maint_txq <= pick_maint;
      slot_power_txq_q <= mreq_grant[MREQ_POWER];
    end
  end

  // Encoded fields for the maintenance requesters
  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_req_q <= 1'b0;
      slot_op_req      <= MDC_OP_NOP;
      slot_bank_req    <= {MDC_BANK_W{1'b0}};
      slot_ap_req      <= 1'b0;
      slot_maint_req   <= 1'b0;
      slot_mreq_req    <= {MREQ_ID_W{1'b0}};
      slot_power_req_q <= 1'b0;
    end else begin
      slot_valid_req_q <= pick_valid;
      slot_op_req <= pick_op;
      slot_bank_req <= pick_bank;
      slot_ap_req <= pick_ap;
      slot_maint_req <= pick_maint;
      slot_mreq_req <= pick_mreq;
      slot_power_req_q <= mreq_grant[MREQ_POWER];
    end
  end

  // One-hot fields for the heads, the pick and the bank table
  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_cmd_q <= {SC_SLOT_NUM{1'b0}};
      slot_bank_pick <= {MDC_NUM_BANKS{1'b0}};
      slot_req_q <= {NUM_REQ{1'b0}};
      slot_traffic_col_q <= 1'b0;
    end else begin
      slot_cmd_q <= pick_cmd;
      slot_bank_pick <= pick_bank_hot;
      slot_req_q <= mreq_grant;
      slot_traffic_col_q <= pick_traffic_col;
    end
  end

  // Traffic column command for the first stage and the batch counter
  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_col_s1  <= 1'b0;
      slot_qidx_s1 <= {IDX_W{1'b0}};
    end else begin
      slot_col_s1  <= pick_traffic_col;
      slot_qidx_s1 <= pick_qidx;
    end
  end

  // One-hot fields for the channel windows of the timing engine
  reg [SC_SLOT_NUM-1:0] slot_cmd_chan_q;
  reg [MDC_NUM_BANKS-1:0] slot_bank_chan_q;
  reg slot_power_chan_q;

  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_cmd_chan_q   <= {SC_SLOT_NUM{1'b0}};
      slot_bank_chan_q  <= {MDC_NUM_BANKS{1'b0}};
      slot_power_chan_q <= 1'b0;
    end else begin
      slot_cmd_chan_q   <= pick_cmd;
      slot_bank_chan_q  <= pick_bank_hot;
      slot_power_chan_q <= mreq_grant[MREQ_POWER];
    end
  end

  // One-hot fields for the bank timing units, one copy per bank group
  reg [SC_SLOT_NUM-1:0] slot_cmd_group_q[0:MDC_NUM_BGS-1];
  reg [MDC_NUM_BANKS-1:0] slot_bank_group_q[0:MDC_NUM_BGS-1];
  reg [MDC_NUM_BGS-1:0] slot_power_group_q;

  genvar g;
  generate
    for (g = 0; g < MDC_NUM_BGS; g = g + 1) begin : g_group_copy
      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_cmd_group_q[g]   <= {SC_SLOT_NUM{1'b0}};
          slot_bank_group_q[g]  <= {MDC_NUM_BANKS{1'b0}};
          slot_power_group_q[g] <= 1'b0;
        end else begin
          slot_cmd_group_q[g]   <= pick_cmd;
          slot_bank_group_q[g]  <= pick_bank_hot;
          slot_power_group_q[g] <= mreq_grant[MREQ_POWER];
        end
      end

      assign slot_cmd_group[g*SC_SLOT_NUM+:SC_SLOT_NUM] =
          slot_cmd_group_q[g] & ~({SC_SLOT_NUM{slot_power_group_q[g] && pwr_entry_drop}} & SLOT_ENTRY_CLASSES);
      assign slot_bank_hot_group[g*MDC_NUM_BANKS+:MDC_NUM_BANKS] = slot_bank_group_q[g];
    end
  endgenerate

  // Power-state entry dropped in its slot cycle
  // The power manager sees a rise of the urgency level one cycle late, so an
  // entry command that the new level forbids can already be in the slot.
  // Every copy takes the drop from its own requester flop. Only the entry
  // classes can be dropped, so the gate stays off the heavily loaded bits.
  wire slot_drop = slot_req_q[MREQ_POWER] && pwr_entry_drop;

  assign slot_valid     = slot_valid_q && !(slot_power_phy_q && pwr_entry_drop);
  assign slot_valid_txq = slot_valid_txq_q && !(slot_power_txq_q && pwr_entry_drop);
  assign slot_valid_req = slot_valid_req_q && !(slot_power_req_q && pwr_entry_drop);
  assign slot_cmd_pick  = slot_cmd_q & ~({SC_SLOT_NUM{slot_drop}} & SLOT_ENTRY_CLASSES);
  assign slot_req       = slot_req_q & ~({{(NUM_REQ - 1) {1'b0}}, slot_drop} << MREQ_POWER);
  assign slot_cmd       = slot_cmd_chan_q & ~({SC_SLOT_NUM{slot_power_chan_q && pwr_entry_drop}} & SLOT_ENTRY_CLASSES);
  assign slot_bank_hot  = slot_bank_chan_q;

  // ==========================================================================
  // Queue fields of the slot command
  // ==========================================================================

  // Row, column, port and buffer slot are read once, from the queue entry
  // that the slot names, in the slot cycle and off the pick path. The entry
  // leaves the queue only at the end of the cycle in which its column command
  // is in the slot, and only its own head can issue it, so the fields read
  // here are those of the picked command.
  wire             slot_traffic = slot_valid && !slot_maint;
  wire [DEPTH-1:0] slot_entry;

  genvar e;
  generate
    for (e = 0; e < DEPTH; e = e + 1) begin : g_slot_entry
      localparam [31:0] ENTRY_WORD = e;
      assign slot_entry[e] = slot_traffic && (slot_qidx == ENTRY_WORD[IDX_W-1:0]);
    end
  endgenerate

  reg [MDC_ROW_W-1:0] slot_row_sel;
  reg [MDC_COL_W-1:0] slot_col_sel;
  reg [MDC_PORT_W-1:0] slot_port_sel;
  reg [MDC_SLOT_W-1:0] slot_bslot_sel;
  integer n;

  always @(*) begin
    slot_row_sel   = {MDC_ROW_W{1'b0}};
    slot_col_sel   = {MDC_COL_W{1'b0}};
    slot_port_sel  = {MDC_PORT_W{1'b0}};
    slot_bslot_sel = {MDC_SLOT_W{1'b0}};
    for (n = 0; n < DEPTH; n = n + 1) begin
      slot_row_sel   = slot_row_sel | ({MDC_ROW_W{slot_entry[n]}} & txq_row[n*16+:16]);
      slot_col_sel   = slot_col_sel | ({MDC_COL_W{slot_entry[n]}} & txq_col[n*6+:6]);
      slot_port_sel  = slot_port_sel | ({MDC_PORT_W{slot_entry[n]}} & txq_port[n*2+:2]);
      slot_bslot_sel = slot_bslot_sel | ({MDC_SLOT_W{slot_entry[n]}} & txq_bslot[n*7+:7]);
    end
  end

  assign slot_row   = slot_row_sel;
  assign slot_col   = slot_col_sel;
  assign slot_port  = slot_port_sel;
  assign slot_bslot = slot_bslot_sel;

endmodule
