// ============================================================================
// mdc_txq_gate.v : parameter shell around the mdc_txq netlist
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
    output wire [            6:0] txq_wcount,
    output wire                   txq_wr_starved,
    output wire                   txq_urg_wait,

    // ------------------------------------------------------------------------
    // Status
    // ------------------------------------------------------------------------
    output wire       txq_empty,
    output wire [6:0] txq_count
);

  // ==========================================================================
  // Netlist of the instance's parameter set
  // ==========================================================================
  // The netlist carries no parameters and is named by the values it was
  // synthesized with, so an instance with any other values stops the run.
  generate
    if (DEPTH == 48 && IDX_W == 6) begin : g_netlist
      mdc_txq_netlist_DEPTH_48_IDX_W_6 u_netlist (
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
          .txq_empty      (txq_empty),
          .txq_count      (txq_count)
      );
    end else begin : g_no_netlist
      initial begin
        $display("FAIL no mdc_txq netlist has DEPTH %0d, IDX_W %0d", DEPTH, IDX_W);
        $fatal(1);
      end
    end
  endgenerate

endmodule
