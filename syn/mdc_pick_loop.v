// ============================================================================
// mdc_pick_loop.v : scheduler and timing engine for placement timing
// ============================================================================

module mdc_pick_loop #(
    parameter DEPTH = 48,
    parameter IDX_W = 6
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Scheduler and timing-engine inputs
    // ------------------------------------------------------------------------
    input  wire [31:0]            cfg_ctrl_in,
    input  wire [31:0]            cfg_sched0_in,
    input  wire [31:0]            cfg_sched1_in,
    input  wire                   tset_swap_in,
    input  wire                   init_done_in,
    input  wire                   sched_hold_in,
    input  wire                   pif_rd_block_in,
    input  wire                   pwr_entry_drop_in,
    input  wire [DEPTH-1:0]       txq_ready_in,
    input  wire [DEPTH-1:0]       txq_write_in,
    input  wire [DEPTH-1:0]       txq_masked_in,
    input  wire [DEPTH-1:0]       txq_hit_in,
    input  wire [DEPTH-1:0]       txq_bopen_in,
    input  wire [DEPTH-1:0]       txq_depblk_in,
    input  wire [DEPTH-1:0]       txq_rd_eff_in,
    input  wire [DEPTH-1:0]       txq_wr_eff_in,
    input  wire [DEPTH-1:0]       txq_starve_eff_in,
    input  wire [DEPTH-1:0]       txq_urg_eff_in,
    input  wire [DEPTH-1:0]       txq_mate_in,
    input  wire [DEPTH*4-1:0]     txq_bank_in,
    input  wire [DEPTH*16-1:0]    txq_row_in,
    input  wire [DEPTH*6-1:0]     txq_col_in,
    input  wire [DEPTH*2-1:0]     txq_port_in,
    input  wire [DEPTH*7-1:0]     txq_bslot_in,
    input  wire [DEPTH*16-1:0]    txq_age_in,
    input  wire [DEPTH*DEPTH-1:0] txq_older_in,
    input  wire [6:0]             txq_wcount_in,
    input  wire                   txq_wr_starved_in,
    input  wire                   txq_urg_wait_in,
    input  wire [3:0]             mreq_valid_in,
    input  wire [19:0]            mreq_op_in,
    input  wire [15:0]            mreq_bank_in,
    input  wire [31:0]            mreq_mra_in,
    input  wire [31:0]            mreq_mrop_in,
    input  wire [3:0]             mreq_force_in,
    input  wire [63:0]            mreq_banks_in,
    input  wire [511:0]           tset_active_in,

    // ------------------------------------------------------------------------
    // Slot broadcast and scheduler state
    // ------------------------------------------------------------------------
    output reg                    slot_valid_out,
    output reg  [4:0]             slot_op_out,
    output reg  [3:0]             slot_bank_out,
    output reg  [15:0]            slot_row_out,
    output reg  [5:0]             slot_col_out,
    output reg                    slot_ap_out,
    output reg  [7:0]             slot_mra_out,
    output reg  [7:0]             slot_mrop_out,
    output reg  [IDX_W-1:0]       slot_qidx_out,
    output reg  [1:0]             slot_port_out,
    output reg  [6:0]             slot_bslot_out,
    output reg                    slot_maint_out,
    output reg  [1:0]             slot_mreq_out,
    output reg  [15:0]            slot_cmd_out,
    output reg  [15:0]            slot_bank_hot_out,
    output reg  [15:0]            sched_bank_open_out,
    output reg  [255:0]           sched_bank_row_out,
    output reg                    sched_dir_write_out,
    output reg                    sched_turn_out,
    output reg                    tm_idle_out
);

  `include "mdc_regmap.vh"

  // ==========================================================================
  // Input registers
  // ==========================================================================
  reg [31:0]            cfg_ctrl_q;
  reg [31:0]            cfg_sched0_q;
  reg [31:0]            cfg_sched1_q;
  reg                   tset_swap_q;
  reg                   init_done_q;
  reg                   sched_hold_q;
  reg                   pif_rd_block_q;
  reg                   pwr_entry_drop_q;
  reg [DEPTH-1:0]       txq_ready_q;
  reg [DEPTH-1:0]       txq_write_q;
  reg [DEPTH-1:0]       txq_masked_q;
  reg [DEPTH-1:0]       txq_hit_q;
  reg [DEPTH-1:0]       txq_bopen_q;
  reg [DEPTH-1:0]       txq_depblk_q;
  reg [DEPTH-1:0]       txq_rd_eff_q;
  reg [DEPTH-1:0]       txq_wr_eff_q;
  reg [DEPTH-1:0]       txq_starve_eff_q;
  reg [DEPTH-1:0]       txq_urg_eff_q;
  reg [DEPTH-1:0]       txq_mate_q;
  reg [DEPTH*4-1:0]     txq_bank_q;
  reg [DEPTH*16-1:0]    txq_row_q;
  reg [DEPTH*6-1:0]     txq_col_q;
  reg [DEPTH*2-1:0]     txq_port_q;
  reg [DEPTH*7-1:0]     txq_bslot_q;
  reg [DEPTH*16-1:0]    txq_age_q;
  reg [DEPTH*DEPTH-1:0] txq_older_q;
  reg [6:0]             txq_wcount_q;
  reg                   txq_wr_starved_q;
  reg                   txq_urg_wait_q;
  reg [3:0]             mreq_valid_q;
  reg [19:0]            mreq_op_q;
  reg [15:0]            mreq_bank_q;
  reg [31:0]            mreq_mra_q;
  reg [31:0]            mreq_mrop_q;
  reg [3:0]             mreq_force_q;
  reg [63:0]            mreq_banks_q;
  reg [511:0]           tset_active_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_ctrl_q       <= {32{1'b0}};
      cfg_sched0_q     <= {32{1'b0}};
      cfg_sched1_q     <= {32{1'b0}};
      tset_swap_q      <= 1'b0;
      init_done_q      <= 1'b0;
      sched_hold_q     <= 1'b0;
      pif_rd_block_q   <= 1'b0;
      pwr_entry_drop_q <= 1'b0;
      txq_ready_q      <= {DEPTH{1'b0}};
      txq_write_q      <= {DEPTH{1'b0}};
      txq_masked_q     <= {DEPTH{1'b0}};
      txq_hit_q        <= {DEPTH{1'b0}};
      txq_bopen_q      <= {DEPTH{1'b0}};
      txq_depblk_q     <= {DEPTH{1'b0}};
      txq_rd_eff_q     <= {DEPTH{1'b0}};
      txq_wr_eff_q     <= {DEPTH{1'b0}};
      txq_starve_eff_q <= {DEPTH{1'b0}};
      txq_urg_eff_q    <= {DEPTH{1'b0}};
      txq_mate_q       <= {DEPTH{1'b0}};
      txq_bank_q       <= {(DEPTH*4){1'b0}};
      txq_row_q        <= {(DEPTH*16){1'b0}};
      txq_col_q        <= {(DEPTH*6){1'b0}};
      txq_port_q       <= {(DEPTH*2){1'b0}};
      txq_bslot_q      <= {(DEPTH*7){1'b0}};
      txq_age_q        <= {(DEPTH*16){1'b0}};
      txq_older_q      <= {(DEPTH*DEPTH){1'b0}};
      txq_wcount_q     <= {7{1'b0}};
      txq_wr_starved_q <= 1'b0;
      txq_urg_wait_q   <= 1'b0;
      mreq_valid_q     <= {4{1'b0}};
      mreq_op_q        <= {20{1'b0}};
      mreq_bank_q      <= {16{1'b0}};
      mreq_mra_q       <= {32{1'b0}};
      mreq_mrop_q      <= {32{1'b0}};
      mreq_force_q     <= {4{1'b0}};
      mreq_banks_q     <= {64{1'b0}};
      tset_active_q    <= {512{1'b0}};
    end else begin
      cfg_ctrl_q       <= cfg_ctrl_in;
      cfg_sched0_q     <= cfg_sched0_in;
      cfg_sched1_q     <= cfg_sched1_in;
      tset_swap_q      <= tset_swap_in;
      init_done_q      <= init_done_in;
      sched_hold_q     <= sched_hold_in;
      pif_rd_block_q   <= pif_rd_block_in;
      pwr_entry_drop_q <= pwr_entry_drop_in;
      txq_ready_q      <= txq_ready_in;
      txq_write_q      <= txq_write_in;
      txq_masked_q     <= txq_masked_in;
      txq_hit_q        <= txq_hit_in;
      txq_bopen_q      <= txq_bopen_in;
      txq_depblk_q     <= txq_depblk_in;
      txq_rd_eff_q     <= txq_rd_eff_in;
      txq_wr_eff_q     <= txq_wr_eff_in;
      txq_starve_eff_q <= txq_starve_eff_in;
      txq_urg_eff_q    <= txq_urg_eff_in;
      txq_mate_q       <= txq_mate_in;
      txq_bank_q       <= txq_bank_in;
      txq_row_q        <= txq_row_in;
      txq_col_q        <= txq_col_in;
      txq_port_q       <= txq_port_in;
      txq_bslot_q      <= txq_bslot_in;
      txq_age_q        <= txq_age_in;
      txq_older_q      <= txq_older_in;
      txq_wcount_q     <= txq_wcount_in;
      txq_wr_starved_q <= txq_wr_starved_in;
      txq_urg_wait_q   <= txq_urg_wait_in;
      mreq_valid_q     <= mreq_valid_in;
      mreq_op_q        <= mreq_op_in;
      mreq_bank_q      <= mreq_bank_in;
      mreq_mra_q       <= mreq_mra_in;
      mreq_mrop_q      <= mreq_mrop_in;
      mreq_force_q     <= mreq_force_in;
      mreq_banks_q     <= mreq_banks_in;
      tset_active_q    <= tset_active_in;
    end
  end

  // ==========================================================================
  // Slot and legality nets between the units
  // ==========================================================================
  wire [15:0]            tm_act_ok;
  wire [15:0]            tm_rd_ok;
  wire [15:0]            tm_wr_ok;
  wire [15:0]            tm_mwr_ok;
  wire [15:0]            tm_pre_ok;
  wire [15:0]            tm_refpb_ok;
  wire                   tm_prea_ok;
  wire                   tm_refab_ok;
  wire                   tm_mrw_ok;
  wire                   tm_mrr_ok;
  wire                   tm_pde_ok;
  wire                   tm_pdx_ok;
  wire                   tm_sre_ok;
  wire                   tm_srx_ok;
  wire                   tm_zqs_ok;
  wire                   tm_zql_ok;
  wire                   slot_valid;
  wire [4:0]             slot_op;
  wire [3:0]             slot_bank;
  wire [15:0]            slot_row;
  wire [5:0]             slot_col;
  wire                   slot_ap;
  wire [7:0]             slot_mra;
  wire [7:0]             slot_mrop;
  wire [IDX_W-1:0]       slot_qidx;
  wire [1:0]             slot_port;
  wire [6:0]             slot_bslot;
  wire                   slot_maint;
  wire [1:0]             slot_mreq;
  wire [15:0]            slot_cmd;
  wire [15:0]            slot_bank_hot;
  wire [15:0]            sched_bank_open;
  wire [255:0]           sched_bank_row;
  wire                   sched_dir_write;
  wire                   sched_turn;
  wire                   tm_idle;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0]             mreq_grant;
  wire                   pick_valid;
  wire [4:0]             pick_op;
  wire [3:0]             pick_bank;
  wire                   pick_ap;
  wire                   pick_maint;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Timing engine
  // ==========================================================================
  mdc_timing u_timing (
      .clk          (clk),
      .rst_n        (rst_n),
      .tset_active  (tset_active_q),
      .tset_swap    (tset_swap_q),
      .cfg_bank16   (cfg_ctrl_q[CTRL_BANK16]),
      .cfg_refpb_faw(cfg_ctrl_q[CTRL_REFPB_FAW]),
      .slot_valid   (slot_valid),
      .slot_op      (slot_op),
      .slot_bank    (slot_bank),
      .slot_ap      (slot_ap),
      .slot_cmd     (slot_cmd),
      .slot_bank_hot(slot_bank_hot),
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
  mdc_sched #(
      .DEPTH(DEPTH),
      .IDX_W(IDX_W)
  ) u_sched (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_ctrl       (cfg_ctrl_q),
      .cfg_sched0     (cfg_sched0_q),
      .cfg_sched1     (cfg_sched1_q),
      .tset_swap      (tset_swap_q),
      .init_done      (init_done_q),
      .sched_hold     (sched_hold_q),
      .pif_rd_block   (pif_rd_block_q),
      .pwr_entry_drop (pwr_entry_drop_q),
      .txq_ready      (txq_ready_q),
      .txq_write      (txq_write_q),
      .txq_masked     (txq_masked_q),
      .txq_hit        (txq_hit_q),
      .txq_bopen      (txq_bopen_q),
      .txq_depblk     (txq_depblk_q),
      .txq_rd_eff     (txq_rd_eff_q),
      .txq_wr_eff     (txq_wr_eff_q),
      .txq_starve_eff (txq_starve_eff_q),
      .txq_urg_eff    (txq_urg_eff_q),
      .txq_mate       (txq_mate_q),
      .txq_bank       (txq_bank_q),
      .txq_row        (txq_row_q),
      .txq_col        (txq_col_q),
      .txq_port       (txq_port_q),
      .txq_bslot      (txq_bslot_q),
      .txq_age        (txq_age_q),
      .txq_older      (txq_older_q),
      .txq_wcount     (txq_wcount_q),
      .txq_wr_starved (txq_wr_starved_q),
      .txq_urg_wait   (txq_urg_wait_q),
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
      .mreq_valid     (mreq_valid_q),
      .mreq_op        (mreq_op_q),
      .mreq_bank      (mreq_bank_q),
      .mreq_mra       (mreq_mra_q),
      .mreq_mrop      (mreq_mrop_q),
      .mreq_force     (mreq_force_q),
      .mreq_banks     (mreq_banks_q),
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
      .sched_bank_open(sched_bank_open),
      .sched_bank_row (sched_bank_row),
      .sched_dir_write(sched_dir_write),
      .sched_turn     (sched_turn)
  );

  // ==========================================================================
  // Output registers
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_out      <= 1'b0;
      slot_op_out         <= {5{1'b0}};
      slot_bank_out       <= {4{1'b0}};
      slot_row_out        <= {16{1'b0}};
      slot_col_out        <= {6{1'b0}};
      slot_ap_out         <= 1'b0;
      slot_mra_out        <= {8{1'b0}};
      slot_mrop_out       <= {8{1'b0}};
      slot_qidx_out       <= {IDX_W{1'b0}};
      slot_port_out       <= {2{1'b0}};
      slot_bslot_out      <= {7{1'b0}};
      slot_maint_out      <= 1'b0;
      slot_mreq_out       <= {2{1'b0}};
      slot_cmd_out        <= {16{1'b0}};
      slot_bank_hot_out   <= {16{1'b0}};
      sched_bank_open_out <= {16{1'b0}};
      sched_bank_row_out  <= {256{1'b0}};
      sched_dir_write_out <= 1'b0;
      sched_turn_out      <= 1'b0;
      tm_idle_out         <= 1'b0;
    end else begin
      slot_valid_out      <= slot_valid;
      slot_op_out         <= slot_op;
      slot_bank_out       <= slot_bank;
      slot_row_out        <= slot_row;
      slot_col_out        <= slot_col;
      slot_ap_out         <= slot_ap;
      slot_mra_out        <= slot_mra;
      slot_mrop_out       <= slot_mrop;
      slot_qidx_out       <= slot_qidx;
      slot_port_out       <= slot_port;
      slot_bslot_out      <= slot_bslot;
      slot_maint_out      <= slot_maint;
      slot_mreq_out       <= slot_mreq;
      slot_cmd_out        <= slot_cmd;
      slot_bank_hot_out   <= slot_bank_hot;
      sched_bank_open_out <= sched_bank_open;
      sched_bank_row_out  <= sched_bank_row;
      sched_dir_write_out <= sched_dir_write;
      sched_turn_out      <= sched_turn;
      tm_idle_out         <= tm_idle;
    end
  end

endmodule
