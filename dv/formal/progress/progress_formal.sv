// ============================================================================
// progress_formal.sv : starved entries issue within a bound
// ============================================================================

module progress_formal #(
    parameter BOUND = 24
) (
    input wire       clk,
    input wire       ins_req,
    input wire       ins_write,
    input wire       ins_masked,
    input wire [1:0] ins_port,
    input wire       ins_bank,
    input wire       ins_row,
    input wire       ins_col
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

  // ==========================================================================
  // Symbolic settings, held for the run
  // ==========================================================================

  // Every maintenance function is off (CTRL 0), as the service bound of the
  // scheduler policy requires, and a batch has a maximum length
  reg  [31:0] cfg_txq;
  reg  [31:0] cfg_sched0;
  reg  [31:0] cfg_sched1;
  wire [15:0] cfg_starve = cfg_txq[31:16];

  always @(posedge clk) begin
    cfg_txq    <= cfg_txq;
    cfg_sched0 <= cfg_sched0;
    cfg_sched1 <= cfg_sched1;
  end

  always @(*) begin
    assume ((cfg_starve != 16'd0) && (cfg_starve <= 16'd3));
    assume (cfg_sched0[29:24] != 6'd0);
  end

  // ==========================================================================
  // Queue and scheduler
  // ==========================================================================

  wire                   txq_acc_rd;
  wire                   txq_acc_urg;
  wire                   txq_acc_wr;
  wire [DEPTH-1:0]       txq_ready;
  wire [DEPTH-1:0]       txq_write;
  wire [DEPTH-1:0]       txq_masked;
  wire [DEPTH-1:0]       txq_hit;
  wire [DEPTH-1:0]       txq_bopen;
  wire [DEPTH-1:0]       txq_depblk;
  wire [DEPTH-1:0]       txq_rd_eff;
  wire [DEPTH-1:0]       txq_wr_eff;
  wire [DEPTH-1:0]       txq_starve_eff;
  wire [DEPTH-1:0]       txq_urg_eff;
  wire [DEPTH-1:0]       txq_mate;
  wire [DEPTH*4-1:0]     txq_bank;
  wire [DEPTH*16-1:0]    txq_row;
  wire [DEPTH*6-1:0]     txq_col;
  wire [DEPTH*2-1:0]     txq_port;
  wire [DEPTH*7-1:0]     txq_bslot;
  wire [DEPTH*16-1:0]    txq_age;
  wire [DEPTH*DEPTH-1:0] txq_older;
  wire [6:0]             txq_wcount;
  wire                   txq_wr_starved;
  wire                   txq_urg_wait;
  wire [6:0]             txq_count;
  wire [15:0]            sched_bank_open;
  wire [255:0]           sched_bank_row;

  wire                   slot_valid;
  wire [4:0]             slot_op;
  wire [3:0]             slot_bank;
  wire [15:0]            slot_row;
  wire                   slot_ap;
  wire [IDX_W-1:0]       slot_qidx;
  wire                   slot_maint;

  // The tag is read from the queue entry that the slot names, which stays in
  // the queue until the end of that cycle
  wire [TAG_W-1:0]       slot_tag = txq_bslot[slot_qidx*7+:TAG_W];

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

  wire ins_valid = rst_n && ins_req && (ins_write ? txq_acc_wr : txq_acc_rd) && !tag_full;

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
      .slot_valid     (slot_valid),
      .slot_op        (slot_op),
      .slot_bank      (slot_bank),
      .slot_row       (slot_row),
      .slot_ap        (slot_ap),
      .slot_qidx      (slot_qidx),
      .slot_maint     (slot_maint),
      .sched_bank_open(sched_bank_open),
      .sched_bank_row (sched_bank_row),
      .txq_ready      (txq_ready),
      .txq_write      (txq_write),
      .txq_masked     (txq_masked),
      .txq_hit        (txq_hit),
      .txq_bopen      (txq_bopen),
      .txq_depblk     (txq_depblk),
      .txq_rd_eff     (txq_rd_eff),
      .txq_wr_eff     (txq_wr_eff),
      .txq_starve_eff (txq_starve_eff),
      .txq_urg_eff    (txq_urg_eff),
      .txq_mate       (txq_mate),
      .txq_bank       (txq_bank),
      .txq_row        (txq_row),
      .txq_col        (txq_col),
      .txq_port       (txq_port),
      .txq_bslot      (txq_bslot),
      .txq_age        (txq_age),
      .txq_older      (txq_older),
      .txq_wcount     (txq_wcount),
      .txq_wr_starved (txq_wr_starved),
      .txq_urg_wait   (txq_urg_wait),
      .txq_empty      (),
      .txq_count      (txq_count)
  );

  // Every command is legal in every cycle, so the bound is one of policy
  mdc_sched #(
      .DEPTH(DEPTH),
      .IDX_W(IDX_W)
  ) u_sched (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_ctrl       (32'd0),
      .cfg_sched0     (cfg_sched0),
      .cfg_sched1     (cfg_sched1),
      .tset_swap      (1'b0),
      .init_done      (1'b1),
      .sched_hold     (1'b0),
      .pif_rd_block   (1'b0),
      .pwr_entry_drop (1'b0),
      .txq_ready      (txq_ready),
      .txq_write      (txq_write),
      .txq_masked     (txq_masked),
      .txq_hit        (txq_hit),
      .txq_bopen      (txq_bopen),
      .txq_depblk     (txq_depblk),
      .txq_rd_eff     (txq_rd_eff),
      .txq_wr_eff     (txq_wr_eff),
      .txq_starve_eff (txq_starve_eff),
      .txq_urg_eff    (txq_urg_eff),
      .txq_mate       (txq_mate),
      .txq_bank       (txq_bank),
      .txq_row        (txq_row),
      .txq_col        (txq_col),
      .txq_port       (txq_port),
      .txq_bslot      (txq_bslot),
      .txq_age        (txq_age),
      .txq_older      (txq_older),
      .txq_wcount     (txq_wcount),
      .txq_wr_starved (txq_wr_starved),
      .txq_urg_wait   (txq_urg_wait),
      .tm_act_ok      (16'hffff),
      .tm_rd_ok       (16'hffff),
      .tm_wr_ok       (16'hffff),
      .tm_mwr_ok      (16'hffff),
      .tm_pre_ok      (16'hffff),
      .tm_refpb_ok    (16'hffff),
      .tm_prea_ok     (1'b1),
      .tm_refab_ok    (1'b1),
      .tm_mrw_ok      (1'b1),
      .tm_mrr_ok      (1'b1),
      .tm_pde_ok      (1'b1),
      .tm_pdx_ok      (1'b1),
      .tm_sre_ok      (1'b1),
      .tm_srx_ok      (1'b1),
      .tm_zqs_ok      (1'b1),
      .tm_zql_ok      (1'b1),
      .mreq_valid     (4'd0),
      .mreq_op        (20'd0),
      .mreq_bank      (16'd0),
      .mreq_mra       (32'd0),
      .mreq_mrop      (32'd0),
      .mreq_force     (4'd0),
      .mreq_banks     (64'd0),
      .mreq_grant     (),
      .pick_valid     (),
      .pick_op        (),
      .pick_bank      (),
      .pick_ap        (),
      .pick_maint     (),
      .slot_valid     (slot_valid),
      .slot_op        (slot_op),
      .slot_bank      (slot_bank),
      .slot_row       (slot_row),
      .slot_col       (),
      .slot_ap        (slot_ap),
      .slot_mra       (),
      .slot_mrop      (),
      .slot_qidx      (slot_qidx),
      .slot_port      (),
      .slot_bslot     (),
      .slot_maint     (slot_maint),
      .slot_mreq      (),
      .sched_bank_open(sched_bank_open),
      .sched_bank_row (sched_bank_row),
      .sched_dir_write(),
      .sched_turn     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Ages of the queued chunks
  // ==========================================================================

  wire             depart = slot_valid && !slot_maint &&
                            ((slot_op == MDC_OP_RD) || (slot_op == MDC_OP_WR) || (slot_op == MDC_OP_MWR));
  reg  [5:0]       age_q [0:TAGS-1];

  integer t;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= {TAGS{1'b0}};
    end else begin
      for (t = 0; t < TAGS; t = t + 1) begin
        age_q[t] <= (age_q[t] == 6'h3f) ? age_q[t] : age_q[t] + 6'd1;
      end
      if (depart) live_q[slot_tag] <= 1'b0;
      if (ins_valid) begin
        live_q[tag_free] <= 1'b1;
        age_q[tag_free]  <= 6'd0;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // A chunk issues its column command within BOUND cycles after its
  // starvation limit, so it is in the slot by age STARVE + BOUND
  genvar g;
  generate
    for (g = 0; g < TAGS; g = g + 1) begin : g_tag
      wire [5:0] age = age_q[g];
      wire       issued = depart && (slot_tag == g);
      wire       late = live_q[g] && !issued && ({10'd0, age} >= cfg_starve + BOUND);
      a_progress: assert property (@(posedge clk) !rst_n || !late);
    end
  endgenerate

  // Reachability: a starved chunk issues while the queue is full
  c_starved: cover property (@(posedge clk) rst_n && depart && (txq_count == 7'd4) &&
                             (txq_starve_eff != {DEPTH{1'b0}}));

endmodule
