// ============================================================================
// mdc_sched_gate.v : parameter shell around the mdc_sched netlist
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
    output wire [      4:0] slot_op,
    output wire [      3:0] slot_bank,
    output wire [     15:0] slot_row,
    output wire [      5:0] slot_col,
    output wire             slot_ap,
    output wire [      7:0] slot_mra,
    output wire [      7:0] slot_mrop,
    output wire [IDX_W-1:0] slot_qidx,
    output wire [      1:0] slot_port,
    output wire [      6:0] slot_bslot,
    output wire             slot_maint,
    output wire [      1:0] slot_mreq,
    output wire [     15:0] slot_cmd,
    output wire [     15:0] slot_bank_hot,
    output wire [ 4*16-1:0] slot_cmd_group,
    output wire [ 4*16-1:0] slot_bank_hot_group,

    // ------------------------------------------------------------------------
    // Command slot copies for the queue and the maintenance requesters
    // ------------------------------------------------------------------------
    output wire       slot_valid_txq,
    output wire [4:0] slot_op_txq,
    output wire [3:0] slot_bank_txq,
    output wire       slot_ap_txq,
    output wire       slot_maint_txq,
    output wire       slot_valid_req,
    output wire [4:0] slot_op_req,
    output wire [3:0] slot_bank_req,
    output wire       slot_ap_req,
    output wire       slot_maint_req,
    output wire [1:0] slot_mreq_req,

    // ------------------------------------------------------------------------
    // Status
    // ------------------------------------------------------------------------
    output wire [ 15:0] sched_bank_open,
    output wire [255:0] sched_bank_row,
    output wire         sched_dir_write,
    output wire         sched_turn
);

  // ==========================================================================
  // Netlist of the instance's parameter set
  // ==========================================================================
  // The netlist carries no parameters and is named by the values it was
  // synthesized with, so an instance with any other values stops the run.
  generate
    if (DEPTH == 48 && IDX_W == 6) begin : g_netlist
      mdc_sched_netlist_DEPTH_48_IDX_W_6 u_netlist (
          .clk                (clk),
          .rst_n              (rst_n),
          .cfg_ctrl           (cfg_ctrl),
          .cfg_sched0         (cfg_sched0),
          .cfg_sched1         (cfg_sched1),
          .tset_swap          (tset_swap),
          .init_done          (init_done),
          .sched_hold         (sched_hold),
          .pif_rd_block       (pif_rd_block),
          .pwr_entry_drop     (pwr_entry_drop),
          .txq_ready          (txq_ready),
          .txq_write          (txq_write),
          .txq_masked         (txq_masked),
          .txq_hit            (txq_hit),
          .txq_bopen          (txq_bopen),
          .txq_depblk         (txq_depblk),
          .txq_rd_eff         (txq_rd_eff),
          .txq_wr_eff         (txq_wr_eff),
          .txq_starve_eff     (txq_starve_eff),
          .txq_urg_eff        (txq_urg_eff),
          .txq_mate           (txq_mate),
          .txq_bank           (txq_bank),
          .txq_row            (txq_row),
          .txq_col            (txq_col),
          .txq_port           (txq_port),
          .txq_bslot          (txq_bslot),
          .txq_age            (txq_age),
          .txq_older          (txq_older),
          .txq_wcount         (txq_wcount),
          .txq_wr_starved     (txq_wr_starved),
          .txq_urg_wait       (txq_urg_wait),
          .tm_act_ok          (tm_act_ok),
          .tm_rd_ok           (tm_rd_ok),
          .tm_wr_ok           (tm_wr_ok),
          .tm_mwr_ok          (tm_mwr_ok),
          .tm_pre_ok          (tm_pre_ok),
          .tm_refpb_ok        (tm_refpb_ok),
          .tm_prea_ok         (tm_prea_ok),
          .tm_refab_ok        (tm_refab_ok),
          .tm_mrw_ok          (tm_mrw_ok),
          .tm_mrr_ok          (tm_mrr_ok),
          .tm_pde_ok          (tm_pde_ok),
          .tm_pdx_ok          (tm_pdx_ok),
          .tm_sre_ok          (tm_sre_ok),
          .tm_srx_ok          (tm_srx_ok),
          .tm_zqs_ok          (tm_zqs_ok),
          .tm_zql_ok          (tm_zql_ok),
          .mreq_valid         (mreq_valid),
          .mreq_op            (mreq_op),
          .mreq_bank          (mreq_bank),
          .mreq_mra           (mreq_mra),
          .mreq_mrop          (mreq_mrop),
          .mreq_force         (mreq_force),
          .mreq_banks         (mreq_banks),
          .mreq_grant         (mreq_grant),
          .pick_valid         (pick_valid),
          .pick_op            (pick_op),
          .pick_bank          (pick_bank),
          .pick_ap            (pick_ap),
          .pick_maint         (pick_maint),
          .slot_valid         (slot_valid),
          .slot_op            (slot_op),
          .slot_bank          (slot_bank),
          .slot_row           (slot_row),
          .slot_col           (slot_col),
          .slot_ap            (slot_ap),
          .slot_mra           (slot_mra),
          .slot_mrop          (slot_mrop),
          .slot_qidx          (slot_qidx),
          .slot_port          (slot_port),
          .slot_bslot         (slot_bslot),
          .slot_maint         (slot_maint),
          .slot_mreq          (slot_mreq),
          .slot_cmd           (slot_cmd),
          .slot_bank_hot      (slot_bank_hot),
          .slot_cmd_group     (slot_cmd_group),
          .slot_bank_hot_group(slot_bank_hot_group),
          .slot_valid_txq     (slot_valid_txq),
          .slot_op_txq        (slot_op_txq),
          .slot_bank_txq      (slot_bank_txq),
          .slot_ap_txq        (slot_ap_txq),
          .slot_maint_txq     (slot_maint_txq),
          .slot_valid_req     (slot_valid_req),
          .slot_op_req        (slot_op_req),
          .slot_bank_req      (slot_bank_req),
          .slot_ap_req        (slot_ap_req),
          .slot_maint_req     (slot_maint_req),
          .slot_mreq_req      (slot_mreq_req),
          .sched_bank_open    (sched_bank_open),
          .sched_bank_row     (sched_bank_row),
          .sched_dir_write    (sched_dir_write),
          .sched_turn         (sched_turn)
      );
    end else begin : g_no_netlist
      initial begin
        $display("FAIL no mdc_sched netlist has DEPTH %0d, IDX_W %0d", DEPTH, IDX_W);
        $fatal(1);
      end
    end
  endgenerate

endmodule
