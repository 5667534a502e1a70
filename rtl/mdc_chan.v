// ============================================================================
// mdc_chan.v : one memory channel
// ============================================================================

module mdc_chan (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Configuration
    // ------------------------------------------------------------------------
    input wire [ 31:0] cfg_ctrl,
    input wire [ 31:0] cfg_txq,
    input wire [ 31:0] cfg_sched0,
    input wire [ 31:0] cfg_sched1,
    input wire [ 31:0] cfg_phy,
    input wire [ 31:0] cfg_ref0,
    input wire [ 31:0] cfg_ref1,
    input wire [ 31:0] cfg_ref_rate,
    input wire [ 31:0] cfg_pwr0,
    input wire [ 31:0] cfg_pwr1,
    input wire [ 31:0] cfg_cal0,
    input wire [ 31:0] cfg_cal1,
    input wire [ 31:0] cfg_maint_win,
    input wire [511:0] tset_active,
    input wire         tset_swap,
    input wire         init_done,
    input wire         urgent_active,
    // Display urgency straight from the port, registered in the power manager
    input wire [  1:0] urgency_level,
    input wire         disp_rd_pend,
    input wire         port_chunk_pend,

    // ------------------------------------------------------------------------
    // Refresh tick and all-bank refresh with the other channels
    // ------------------------------------------------------------------------
    input  wire ref_tick,
    output wire ref_ab_want,
    output wire ref_ab_force,
    output wire ref_ab_ready,
    output wire ref_ab_join_ok,
    input  wire ref_pair_on,
    input  wire ref_pair_want,
    input  wire ref_pair_force,
    input  wire ref_pair_ready,

    // ------------------------------------------------------------------------
    // Queue insertion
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
    // Port buffers
    // ------------------------------------------------------------------------
    output wire         wb_rd_valid,
    output wire [  1:0] wb_rd_port,
    output wire [  6:0] wb_rd_bslot,
    input  wire [255:0] wb_rd_data,
    input  wire [ 31:0] wb_rd_strb,
    output wire         rb_wr_valid,
    output wire [  1:0] rb_wr_port,
    output wire [  6:0] rb_wr_bslot,
    output wire [255:0] rb_wr_data,
    output wire         rb_wr_err,

    // ------------------------------------------------------------------------
    // PHY
    // ------------------------------------------------------------------------
    output wire         phy_cmd_valid,
    output wire [  4:0] phy_cmd_op,
    output wire [  3:0] phy_cmd_bank,
    output wire [ 15:0] phy_cmd_row,
    output wire [  5:0] phy_cmd_col,
    output wire         phy_cmd_ap,
    output wire [  7:0] phy_cmd_mra,
    output wire [  7:0] phy_cmd_mrop,
    output wire         phy_wr_valid,
    output wire [127:0] phy_wr_data,
    output wire [ 15:0] phy_wr_mask,
    input  wire         phy_rd_valid,
    input  wire [127:0] phy_rd_data,
    input  wire         phy_upd_req,
    output wire         phy_upd_ack,
    input  wire         phy_train_req,
    output wire         phy_train_start,
    input  wire         phy_train_done,

    // ------------------------------------------------------------------------
    // Frequency-change sequencer
    // ------------------------------------------------------------------------
    input  wire        seq_hold,
    input  wire        seq_mreq_valid,
    input  wire [ 4:0] seq_mreq_op,
    input  wire [ 3:0] seq_mreq_bank,
    input  wire [ 7:0] seq_mreq_mra,
    input  wire [ 7:0] seq_mreq_mrop,
    input  wire        seq_mreq_force,
    input  wire [15:0] seq_mreq_banks,
    output wire        chan_slot_valid,
    output wire        chan_slot_maint,
    output wire [ 1:0] chan_slot_mreq,
    input  wire        seq_ref_prep,
    output wire        ref_prep_done,
    input  wire        seq_busy,
    input  wire        seq_train_req,
    output wire        seq_train_done,
    output wire        chan_idle,
    output wire        chan_tm_idle,

    // ------------------------------------------------------------------------
    // Status
    // ------------------------------------------------------------------------
    output wire       ev_oos,
    output wire       st_oos,
    output wire [1:0] st_pstate,
    output wire [2:0] st_temp_code,
    output wire       ev_temp_high,
    output wire       st_train_busy,
    output wire       ev_train_done,
    output wire       st_ref_unmet,
    output wire       ev_ref_unmet,
    output wire       st_prog_unmet,
    output wire       ev_prog_unmet
);

  `include "mdc_defs.vh"
  `include "mdc_regmap.vh"
  `include "mdc_tset.vh"

  localparam DEPTH = MDC_TXQ_DEPTH;
  localparam IDX_W = MDC_TXQ_IDX_W;
  localparam [1:0] MREQ_POWER = MDC_MREQ_POWER;

  wire             cfg_bank16 = cfg_ctrl[CTRL_BANK16];
  wire             cfg_refpb_faw = cfg_ctrl[CTRL_REFPB_FAW];

  // ==========================================================================
  // Slot broadcast
  // ==========================================================================
  wire             slot_valid;
  wire [      4:0] slot_op;
  wire [      3:0] slot_bank;
  wire [     15:0] slot_row;
  wire [      5:0] slot_col;
  wire             slot_ap;
  wire [      7:0] slot_mra;
  wire [      7:0] slot_mrop;
  wire [IDX_W-1:0] slot_qidx;
  wire [      1:0] slot_port;
  wire [      6:0] slot_bslot;
  wire             slot_maint;
  wire [      1:0] slot_mreq;
  wire [     15:0] slot_cmd;
  wire [     15:0] slot_bank_hot;
  wire [     63:0] slot_cmd_group;
  wire [     63:0] slot_bank_hot_group;
  wire             slot_valid_txq;
  wire [      4:0] slot_op_txq;
  wire [      3:0] slot_bank_txq;
  wire             slot_ap_txq;
  wire             slot_maint_txq;
  wire             slot_valid_req;
  wire [      4:0] slot_op_req;
  wire [      3:0] slot_bank_req;
  wire             slot_ap_req;
  wire             slot_maint_req;
  wire [      1:0] slot_mreq_req;

  // Scheduler pick of this cycle
  wire             pick_valid;
  wire [      4:0] pick_op;
  wire [      3:0] pick_bank;
  wire             pick_ap;
  wire             pick_maint;

  // ==========================================================================
  // Maintenance requests
  // ==========================================================================
  // Requester order is refresh, calibration, power, sequencer
  wire [      3:0] mreq_valid;
  wire [     19:0] mreq_op;
  wire [     15:0] mreq_bank;
  wire [     31:0] mreq_mra;
  wire [     31:0] mreq_mrop;
  wire [      3:0] mreq_force;
  wire [     63:0] mreq_banks;
  wire [      3:0] mreq_grant;

  wire             ref_mreq_valid;
  wire             ref_mreq_want;
  wire [      4:0] ref_mreq_op;
  wire [      3:0] ref_mreq_bank;
  wire [      7:0] ref_mreq_mra;
  wire [      7:0] ref_mreq_mrop;
  wire             ref_mreq_force;
  wire [     15:0] ref_mreq_banks;

  wire             cal_mreq_valid;
  wire [      4:0] cal_mreq_op;
  wire [      3:0] cal_mreq_bank;
  wire [      7:0] cal_mreq_mra;
  wire [      7:0] cal_mreq_mrop;
  wire             cal_mreq_force;
  wire [     15:0] cal_mreq_banks;
  wire             pwr_mreq_valid;
  wire [      4:0] pwr_mreq_op;
  wire [      3:0] pwr_mreq_bank;
  wire [      7:0] pwr_mreq_mra;
  wire [      7:0] pwr_mreq_mrop;
  wire             pwr_mreq_force;
  wire [     15:0] pwr_mreq_banks;
  wire             pwr_hold;
  wire             pwr_entry_drop;
  wire             pwr_active;
  wire             cal_hold;

  // Refresh ahead of calibration at a deadline
  // A refresh at its deadline keeps every calibration command out of the
  // scheduler until it has gone out, so that a ZQ calibration due again
  // before its last one ended cannot hold off a paired REFAB for good. A
  // joined REFAB is at its deadline once the other channel's refresh is and
  // this channel can join it. The refresh may go out between ZQS and ZQL,
  // because no timing rule ties either of them to a refresh.
  wire cfg_ref_pb = cfg_ctrl[CTRL_REF_PB];
  wire ref_dead = cfg_ref_pb ? ref_mreq_force :
      (ref_ab_force || (ref_pair_force && ref_ab_join_ok));
  wire ref_first = ref_mreq_want && ref_dead;
  wire cal_mreq_offer = cal_mreq_valid && !ref_first;

  assign mreq_valid = {seq_mreq_valid, pwr_mreq_valid, cal_mreq_offer, ref_mreq_valid};
  assign mreq_op    = {seq_mreq_op, pwr_mreq_op, cal_mreq_op, ref_mreq_op};
  assign mreq_bank  = {seq_mreq_bank, pwr_mreq_bank, cal_mreq_bank, ref_mreq_bank};
  assign mreq_mra   = {seq_mreq_mra, pwr_mreq_mra, cal_mreq_mra, ref_mreq_mra};
  assign mreq_mrop  = {seq_mreq_mrop, pwr_mreq_mrop, cal_mreq_mrop, ref_mreq_mrop};
  assign mreq_force = {seq_mreq_force, pwr_mreq_force, cal_mreq_force, ref_mreq_force};
  assign mreq_banks = {seq_mreq_banks, pwr_mreq_banks, cal_mreq_banks, ref_mreq_banks};

  // The sequencer sees its own commands in the slot register
  assign chan_slot_valid = slot_valid;
  assign chan_slot_maint = slot_maint;
  assign chan_slot_mreq  = slot_mreq;

  wire                   sched_hold = seq_hold || pwr_hold || cal_hold;

  // ==========================================================================
  // Transaction queue
  // ==========================================================================
  wire [      DEPTH-1:0] txq_ready;
  wire [      DEPTH-1:0] txq_write;
  wire [      DEPTH-1:0] txq_masked;
  wire [      DEPTH-1:0] txq_hit;
  wire [      DEPTH-1:0] txq_bopen;
  wire [      DEPTH-1:0] txq_depblk;
  wire [      DEPTH-1:0] txq_rd_eff;
  wire [      DEPTH-1:0] txq_wr_eff;
  wire [      DEPTH-1:0] txq_starve_eff;
  wire [      DEPTH-1:0] txq_urg_eff;
  wire [      DEPTH-1:0] txq_mate;
  wire [    DEPTH*4-1:0] txq_bank;
  wire [   DEPTH*16-1:0] txq_row;
  wire [    DEPTH*6-1:0] txq_col;
  wire [    DEPTH*2-1:0] txq_port;
  wire [    DEPTH*7-1:0] txq_bslot;
  wire [   DEPTH*16-1:0] txq_age;
  wire [DEPTH*DEPTH-1:0] txq_older;
  wire [            6:0] txq_wcount;
  wire                   txq_wr_starved;
  wire                   txq_urg_wait;
  wire                   txq_empty;
  wire [            6:0] txq_count;

  wire [           15:0] sched_bank_open;
  wire [          255:0] sched_bank_row;
  wire                   sched_dir_write;
  wire                   sched_turn;

  mdc_txq #(
      .DEPTH(DEPTH),
      .IDX_W(IDX_W)
  ) u_txq (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_txq        (cfg_txq),
      .urgent_active  (urgent_active),
      .ins_valid      (ins_valid),
      .ins_write      (ins_write),
      .ins_port       (ins_port),
      .ins_bslot      (ins_bslot),
      .ins_bank       (ins_bank),
      .ins_row        (ins_row),
      .ins_col        (ins_col),
      .ins_masked     (ins_masked),
      .txq_acc_rd     (txq_acc_rd),
      .txq_acc_urg    (txq_acc_urg),
      .txq_acc_wr     (txq_acc_wr),
      .slot_valid     (slot_valid_txq),
      .slot_op        (slot_op_txq),
      .slot_bank      (slot_bank_txq),
      .slot_row       (slot_row),
      .slot_ap        (slot_ap_txq),
      .slot_qidx      (slot_qidx),
      .slot_maint     (slot_maint_txq),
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
      .txq_empty      (txq_empty),
      .txq_count      (txq_count)
  );

  // ==========================================================================
  // Bank timing engine
  // ==========================================================================
  wire [15:0] tm_act_ok;
  wire [15:0] tm_rd_ok;
  wire [15:0] tm_wr_ok;
  wire [15:0] tm_mwr_ok;
  wire [15:0] tm_pre_ok;
  wire [15:0] tm_refpb_ok;
  wire        tm_prea_ok;
  wire        tm_refab_ok;
  wire        tm_mrw_ok;
  wire        tm_mrr_ok;
  wire        tm_pde_ok;
  wire        tm_pdx_ok;
  wire        tm_sre_ok;
  wire        tm_srx_ok;
  wire        tm_zqs_ok;
  wire        tm_zql_ok;
  wire        tm_idle;

  mdc_timing u_timing (
      .clk          (clk),
      .rst_n        (rst_n),
      .tset_active  (tset_active),
      .tset_swap    (tset_swap),
      .cfg_bank16   (cfg_bank16),
      .cfg_refpb_faw(cfg_refpb_faw),
      .slot_valid   (slot_valid),
      .slot_op      (slot_op),
      .slot_bank    (slot_bank),
      .slot_ap      (slot_ap),
      .slot_cmd     (slot_cmd),
      .slot_bank_hot(slot_bank_hot),
      .slot_cmd_group(slot_cmd_group),
      .slot_bank_hot_group(slot_bank_hot_group),
      .tm_act_ok    (tm_act_ok),
      .tm_rd_ok     (tm_rd_ok),
      .tm_wr_ok     (tm_wr_ok),
      .tm_mwr_ok    (tm_mwr_ok),
      .tm_pre_ok    (tm_pre_ok),
      .tm_refpb_ok  (tm_refpb_ok),
      .tm_prea_ok   (tm_prea_ok),
      .tm_refab_ok  (tm_refab_ok),
      .tm_mrw_ok    (tm_mrw_ok),
      .tm_mrr_ok    (tm_mrr_ok),
      .tm_pde_ok    (tm_pde_ok),
      .tm_pdx_ok    (tm_pdx_ok),
      .tm_sre_ok    (tm_sre_ok),
      .tm_srx_ok    (tm_srx_ok),
      .tm_zqs_ok    (tm_zqs_ok),
      .tm_zql_ok    (tm_zql_ok),
      .tm_idle      (tm_idle)
  );

  // ==========================================================================
  // Scheduler
  // ==========================================================================
  wire pif_rd_block;

  mdc_sched #(
      .DEPTH(DEPTH),
      .IDX_W(IDX_W)
  ) u_sched (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_ctrl       (cfg_ctrl),
      .cfg_sched0     (cfg_sched0),
      .cfg_sched1     (cfg_sched1),
      .tset_swap      (tset_swap),
      .init_done      (init_done),
      .sched_hold     (sched_hold),
      .pif_rd_block   (pif_rd_block),
      .pwr_entry_drop (pwr_entry_drop),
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
      .tm_act_ok      (tm_act_ok),
      .tm_rd_ok       (tm_rd_ok),
      .tm_wr_ok       (tm_wr_ok),
      .tm_mwr_ok      (tm_mwr_ok),
      .tm_pre_ok      (tm_pre_ok),
      .tm_refpb_ok    (tm_refpb_ok),
      .tm_prea_ok     (tm_prea_ok),
      .tm_refab_ok    (tm_refab_ok),
      .tm_mrw_ok      (tm_mrw_ok),
      .tm_mrr_ok      (tm_mrr_ok),
      .tm_pde_ok      (tm_pde_ok),
      .tm_pdx_ok      (tm_pdx_ok),
      .tm_sre_ok      (tm_sre_ok),
      .tm_srx_ok      (tm_srx_ok),
      .tm_zqs_ok      (tm_zqs_ok),
      .tm_zql_ok      (tm_zql_ok),
      .mreq_valid     (mreq_valid),
      .mreq_op        (mreq_op),
      .mreq_bank      (mreq_bank),
      .mreq_mra       (mreq_mra),
      .mreq_mrop      (mreq_mrop),
      .mreq_force     (mreq_force),
      .mreq_banks     (mreq_banks),
      .mreq_grant     (mreq_grant),
      .pick_valid     (pick_valid),
      .pick_op        (pick_op),
      .pick_bank      (pick_bank),
      .pick_ap        (pick_ap),
      .pick_maint     (pick_maint),
      .slot_valid     (slot_valid),
      .slot_op        (slot_op),
      .slot_bank      (slot_bank),
      .slot_row       (slot_row),
      .slot_col       (slot_col),
      .slot_ap        (slot_ap),
      .slot_mra       (slot_mra),
      .slot_mrop      (slot_mrop),
      .slot_qidx      (slot_qidx),
      .slot_port      (slot_port),
      .slot_bslot     (slot_bslot),
      .slot_maint     (slot_maint),
      .slot_mreq      (slot_mreq),
      .slot_cmd       (slot_cmd),
      .slot_bank_hot  (slot_bank_hot),
      .slot_cmd_group (slot_cmd_group),
      .slot_bank_hot_group(slot_bank_hot_group),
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
      .sched_bank_open(sched_bank_open),
      .sched_bank_row (sched_bank_row),
      .sched_dir_write(sched_dir_write),
      .sched_turn     (sched_turn)
  );

  // ==========================================================================
  // PHY interface unit
  // ==========================================================================
  wire       pif_idle;
  wire       mrr_valid;
  wire [1:0] mrr_mreq;
  wire [7:0] mrr_data;
  wire       mrr_err;
  wire       oos_train_req;
  wire       oos_train_done;


  mdc_phy_if u_phy_if (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .tset_active   (tset_active),
      .cfg_phy       (cfg_phy),
      .slot_valid    (slot_valid),
      .slot_op       (slot_op),
      .slot_bank     (slot_bank),
      .slot_row      (slot_row),
      .slot_col      (slot_col),
      .slot_ap       (slot_ap),
      .slot_mra      (slot_mra),
      .slot_mrop     (slot_mrop),
      .slot_port     (slot_port),
      .slot_bslot    (slot_bslot),
      .slot_maint    (slot_maint),
      .slot_mreq     (slot_mreq),
      .phy_cmd_valid (phy_cmd_valid),
      .phy_cmd_op    (phy_cmd_op),
      .phy_cmd_bank  (phy_cmd_bank),
      .phy_cmd_row   (phy_cmd_row),
      .phy_cmd_col   (phy_cmd_col),
      .phy_cmd_ap    (phy_cmd_ap),
      .phy_cmd_mra   (phy_cmd_mra),
      .phy_cmd_mrop  (phy_cmd_mrop),
      .wb_rd_valid   (wb_rd_valid),
      .wb_rd_port    (wb_rd_port),
      .wb_rd_bslot   (wb_rd_bslot),
      .wb_rd_data    (wb_rd_data),
      .wb_rd_strb    (wb_rd_strb),
      .phy_wr_valid  (phy_wr_valid),
      .phy_wr_data   (phy_wr_data),
      .phy_wr_mask   (phy_wr_mask),
      .phy_rd_valid  (phy_rd_valid),
      .phy_rd_data   (phy_rd_data),
      .rb_wr_valid   (rb_wr_valid),
      .rb_wr_port    (rb_wr_port),
      .rb_wr_bslot   (rb_wr_bslot),
      .rb_wr_data    (rb_wr_data),
      .rb_wr_err     (rb_wr_err),
      .mrr_valid     (mrr_valid),
      .mrr_mreq      (mrr_mreq),
      .mrr_data      (mrr_data),
      .mrr_err       (mrr_err),
      .pif_rd_block  (pif_rd_block),
      .pif_idle      (pif_idle),
      .ev_oos        (ev_oos),
      .st_oos        (st_oos),
      .oos_train_req (oos_train_req),
      .oos_train_done(oos_train_done)
  );

  // The sequencer drains only data in flight. Queued entries stay in the
  // queue across a switch, so its idle signal ignores the queue.
  wire chan_quiet = txq_empty && pif_idle;
  // A switch also waits for an update or retraining window that is already
  // open, because no command may go out while one is.
  assign chan_idle    = pif_idle && !phy_upd_ack && !phy_train_start;
  assign chan_tm_idle = tm_idle;

  // ==========================================================================
  // Refresh engine
  // ==========================================================================

  // Queued work per bank
  reg     [15:0] ref_bank_work_q;
  reg     [15:0] bank_work;
  integer        e;
  always @(*) begin
    bank_work = 16'd0;
    for (e = 0; e < DEPTH; e = e + 1) begin
      if (txq_ready[e]) bank_work[txq_bank[e*4+:4]] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ref_bank_work_q <= 16'd0;
    else ref_bank_work_q <= bank_work;
  end

  // Headroom requests of the sequencer, the calibration manager and the
  // power-state manager never overlap.
  wire cal_ref_prep_req;
  wire [7:0] cal_ref_prep_win;
  wire pwr_ref_prep_req;
  wire [7:0] pwr_ref_prep_win;
  wire ref_prep_req = seq_ref_prep || cal_ref_prep_req || pwr_ref_prep_req;

  // A switch asks one refresh more than SWITCH_WIN, as the calibration
  // manager does, because a due can fall between the headroom and the PREA.
  wire [7:0] switch_win = cfg_maint_win[WIN_SWITCH_LSB+:8];
  wire [7:0] switch_prep_win = (&switch_win) ? switch_win : switch_win + 8'd1;
  wire [7:0] ref_prep_win = seq_ref_prep ? switch_prep_win :
      (cal_ref_prep_req ? cal_ref_prep_win : pwr_ref_prep_win);

  // First command or acknowledge of each requester after its window opened
  wire ref_prep_open = phy_upd_ack || phy_train_start || (seq_ref_prep && seq_mreq_valid) ||
      (pwr_ref_prep_req && pwr_mreq_valid);

  // All-bank pair: REFAB legality joins the ready term on its way to the
  // registers of the pair, and never reaches the request of the engine.
  // Ready is withheld while another requester of the channel holds a request,
  // because its grant in the ready cycle would make the REFAB of the go cycle
  // illegal on this channel alone. Nothing else is granted in a ready cycle,
  // as the hold masks traffic and every bank is closed. A calibration request
  // withheld behind a refresh at its deadline cannot be granted, so it does
  // not count.
  wire ref_ab_ready_pre;
  reg ref_ab_ready_q;

  // A channel whose power-state manager waits for its self-refresh headroom
  // counts as awake, because the headroom REFAB may be paired and the other
  // channel then holds its traffic until this channel is ready. A power
  // command in the slot still withholds ready, and in self-refresh the
  // engine is stopped.
  wire pwr_slot = slot_valid_req && slot_maint_req && (slot_mreq_req == MREQ_POWER);
  wire ref_pwr_awake = pwr_active || (pwr_ref_prep_req && !pwr_slot);

  wire ref_ab_other = cal_mreq_offer || pwr_mreq_valid || seq_mreq_valid;
  assign ref_ab_ready = ref_ab_ready_pre && tm_refab_ok && !ref_ab_other;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ref_ab_ready_q <= 1'b0;
    else ref_ab_ready_q <= ref_ab_ready;
  end

  mdc_refresh u_refresh (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_ctrl       (cfg_ctrl),
      .cfg_ref0       (cfg_ref0),
      .cfg_ref1       (cfg_ref1),
      .cfg_ref_rate   (cfg_ref_rate),
      .cfg_maint_win  (cfg_maint_win),
      .ref_tick       (ref_tick),
      .tset_refiab    (tset_active[TS_REFIAB_LSB+:TS_REFIAB_W]),
      .tset_refipb    (tset_active[TS_REFIPB_LSB+:TS_REFIPB_W]),
      .tset_tick      (tset_active[TS_TICK_LSB+:TS_TICK_W]),
      .tset_trfcab    (tset_active[TS_TRFCAB_LSB+:TS_TRFCAB_W]),
      .tset_trfcpb    (tset_active[TS_TRFCPB_LSB+:TS_TRFCPB_W]),
      .tset_trpab     (tset_active[TS_TRPAB_LSB+:TS_TRPAB_W]),
      .tset_trppb     (tset_active[TS_TRPPB_LSB+:TS_TRPPB_W]),
      .tset_tpbr2pbr  (tset_active[TS_TPBR2PBR_LSB+:TS_TPBR2PBR_W]),
      .init_done      (init_done),
      .tset_tppd      (tset_active[TS_TPPD_LSB+:TS_TPPD_W]),
      .tset_tmrd      (tset_active[TS_TMRD_LSB+:TS_TMRD_W]),
      .tset_tzqlat    (tset_active[TS_TZQLAT_LSB+:TS_TZQLAT_W]),
      .tset_tcke      (tset_active[TS_TCKE_LSB+:TS_TCKE_W]),
      .tset_txp       (tset_active[TS_TXP_LSB+:TS_TXP_W]),
      .tset_txsr      (tset_active[TS_TXSR_LSB+:TS_TXSR_W]),
      .cfg_txq        (cfg_txq),
      .cfg_sched0     (cfg_sched0),
      .tset_trcd      (tset_active[TS_TRCD_LSB+:TS_TRCD_W]),
      .tset_tras      (tset_active[TS_TRAS_LSB+:TS_TRAS_W]),
      .tset_trc       (tset_active[TS_TRC_LSB+:TS_TRC_W]),
      .tset_trrd      (tset_active[TS_TRRD_LSB+:TS_TRRD_W]),
      .tset_tfaw      (tset_active[TS_TFAW_LSB+:TS_TFAW_W]),
      .tset_tccdl     (tset_active[TS_TCCDL_LSB+:TS_TCCDL_W]),
      .tset_trtw      (tset_active[TS_TRTW_LSB+:TS_TRTW_W]),
      .tset_twtrl     (tset_active[TS_TWTRL_LSB+:TS_TWTRL_W]),
      .tset_trtp      (tset_active[TS_TRTP_LSB+:TS_TRTP_W]),
      .tset_twtp      (tset_active[TS_TWTP_LSB+:TS_TWTP_W]),
      .tset_trdaact   (tset_active[TS_TRDAACT_LSB+:TS_TRDAACT_W]),
      .tset_twraact   (tset_active[TS_TWRAACT_LSB+:TS_TWRAACT_W]),
      .tset_tpbr2act  (tset_active[TS_TPBR2ACT_LSB+:TS_TPBR2ACT_W]),
      .tset_rwin      (tset_active[TS_RWIN_LSB+:TS_RWIN_W]),
      .tset_caact     (tset_active[TS_CAACT_LSB+:TS_CAACT_W]),
      .tset_cacol     (tset_active[TS_CACOL_LSB+:TS_CACOL_W]),
      .tset_capre     (tset_active[TS_CAPRE_LSB+:TS_CAPRE_W]),
      .tset_caref     (tset_active[TS_CAREF_LSB+:TS_CAREF_W]),
      .chan_idle      (chan_quiet),
      .port_chunk_pend(port_chunk_pend),
      .txq_bank_work  (ref_bank_work_q),
      .sched_bank_open(sched_bank_open),
      .slot_valid     (slot_valid_req),
      .slot_op        (slot_op_req),
      .slot_bank      (slot_bank_req),
      .slot_ap        (slot_ap_req),
      .slot_maint     (slot_maint_req),
      .slot_mreq      (slot_mreq_req),
      .ab_ready_q     (ref_ab_ready_q),
      .pwr_awake      (ref_pwr_awake),
      .tm_refab_ok    (tm_refab_ok),
      .mreq_valid     (ref_mreq_valid),
      .mreq_op        (ref_mreq_op),
      .mreq_bank      (ref_mreq_bank),
      .mreq_mra       (ref_mreq_mra),
      .mreq_mrop      (ref_mreq_mrop),
      .mreq_force     (ref_mreq_force),
      .mreq_banks     (ref_mreq_banks),
      .mreq_want      (ref_mreq_want),
      .ab_want        (ref_ab_want),
      .ab_force       (ref_ab_force),
      .ab_ready       (ref_ab_ready_pre),
      .ab_join_ok     (ref_ab_join_ok),
      .pair_on        (ref_pair_on),
      .pair_want      (ref_pair_want),
      .pair_force     (ref_pair_force),
      .pair_ready     (ref_pair_ready),
      .mrr_valid      (mrr_valid),
      .mrr_mreq       (mrr_mreq),
      .mrr_data       (mrr_data),
      .mrr_err        (mrr_err),
      .ref_prep_req   (ref_prep_req),
      .ref_prep_win   (ref_prep_win),
      .ref_prep_open  (ref_prep_open),
      .ref_prep_done  (ref_prep_done),
      .st_temp_code   (st_temp_code),
      .ev_temp_high   (ev_temp_high),
      .st_ref_unmet   (st_ref_unmet),
      .ev_ref_unmet   (ev_ref_unmet),
      .st_prog_unmet  (st_prog_unmet),
      .ev_prog_unmet  (ev_prog_unmet)
  );

  // ==========================================================================
  // Calibration and power states
  // ==========================================================================
  wire pwr_sr;
  wire cal_wake;

  mdc_calib u_calib (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_ctrl        (cfg_ctrl),
      .cfg_cal0        (cfg_cal0),
      .cfg_cal1        (cfg_cal1),
      .cfg_maint_win   (cfg_maint_win),
      .ref_tick        (ref_tick),
      .init_done       (init_done),
      .seq_busy        (seq_busy),
      .chan_idle       (chan_quiet),
      .pif_idle        (pif_idle),
      .tm_idle         (tm_idle),
      .sched_bank_open (sched_bank_open),
      .slot_valid      (slot_valid_req),
      .slot_op         (slot_op_req),
      .slot_maint      (slot_maint_req),
      .slot_mreq       (slot_mreq_req),
      .other_mreq_valid(ref_mreq_want || seq_mreq_valid),
      .pwr_active      (pwr_active),
      .pwr_sr          (pwr_sr),
      .mreq_valid      (cal_mreq_valid),
      .mreq_op         (cal_mreq_op),
      .mreq_bank       (cal_mreq_bank),
      .mreq_mra        (cal_mreq_mra),
      .mreq_mrop       (cal_mreq_mrop),
      .mreq_force      (cal_mreq_force),
      .mreq_banks      (cal_mreq_banks),
      .cal_hold        (cal_hold),
      .cal_wake        (cal_wake),
      .ref_prep_req    (cal_ref_prep_req),
      .ref_prep_win    (cal_ref_prep_win),
      .ref_prep_done   (ref_prep_done),
      .phy_upd_req     (phy_upd_req),
      .phy_upd_ack     (phy_upd_ack),
      .phy_train_req   (phy_train_req),
      .phy_train_start (phy_train_start),
      .phy_train_done  (phy_train_done),
      .oos_train_req   (oos_train_req),
      .oos_train_done  (oos_train_done),
      .seq_train_req   (seq_train_req),
      .seq_train_done  (seq_train_done),
      .st_train_busy   (st_train_busy),
      .ev_train_done   (ev_train_done)
  );

  mdc_power u_power (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_ctrl       (cfg_ctrl),
      .cfg_pwr0       (cfg_pwr0),
      .cfg_pwr1       (cfg_pwr1),
      .cfg_ref0       (cfg_ref0),
      .tset_txp       (tset_active[TS_TXP_LSB+:TS_TXP_W]),
      .tset_tcke      (tset_active[TS_TCKE_LSB+:TS_TCKE_W]),
      .tset_tsr       (tset_active[TS_TSR_LSB+:TS_TSR_W]),
      .tset_txsr      (tset_active[TS_TXSR_LSB+:TS_TXSR_W]),
      .tset_rdly      (tset_active[TS_RDLY_LSB+:TS_RDLY_W]),
      .tset_rwin      (tset_active[TS_RWIN_LSB+:TS_RWIN_W]),
      .tset_wdly      (tset_active[TS_WDLY_LSB+:TS_WDLY_W]),
      .init_done      (init_done),
      .txq_empty      (txq_empty),
      .ins_valid      (ins_valid),
      .port_chunk_pend(port_chunk_pend),
      .pif_idle       (pif_idle),
      .urgent_active  (urgent_active),
      .disp_rd_pend   (disp_rd_pend),
      .urgency_level  (urgency_level),
      .ref_mreq_valid (ref_mreq_want),
      .cal_mreq_valid (cal_mreq_valid),
      .cal_wake       (cal_wake),
      .seq_busy       (seq_busy),
      .sched_bank_open(sched_bank_open),
      .slot_valid     (slot_valid_req),
      .slot_op        (slot_op_req),
      .slot_maint     (slot_maint_req),
      .slot_mreq      (slot_mreq_req),
      .mreq_valid     (pwr_mreq_valid),
      .mreq_op        (pwr_mreq_op),
      .mreq_bank      (pwr_mreq_bank),
      .mreq_mra       (pwr_mreq_mra),
      .mreq_mrop      (pwr_mreq_mrop),
      .mreq_force     (pwr_mreq_force),
      .mreq_banks     (pwr_mreq_banks),
      .entry_drop     (pwr_entry_drop),
      .ref_prep_req   (pwr_ref_prep_req),
      .ref_prep_win   (pwr_ref_prep_win),
      .ref_prep_done  (ref_prep_done),
      .pwr_hold       (pwr_hold),
      .pwr_active     (pwr_active),
      .pwr_sr         (pwr_sr),
      .st_pstate      (st_pstate)
  );

  wire chan_unused = ^{mreq_grant, pick_maint, txq_count, sched_dir_write, sched_turn};

endmodule
