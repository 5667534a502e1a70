// ============================================================================
// mdc_power_gate.v : probe shell around the mdc_power netlist
// ============================================================================

module mdc_power (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Configuration
    // ------------------------------------------------------------------------
    input wire [31:0] cfg_ctrl,
    input wire [31:0] cfg_pwr0,
    input wire [31:0] cfg_pwr1,
    input wire [31:0] cfg_ref0,
    input wire [ 7:0] tset_txp,
    input wire [ 7:0] tset_tcke,
    input wire [ 7:0] tset_tsr,
    input wire [11:0] tset_txsr,
    input wire [ 5:0] tset_rdly,
    input wire [ 3:0] tset_rwin,
    input wire [ 5:0] tset_wdly,
    input wire        init_done,

    // ------------------------------------------------------------------------
    // Channel activity
    // ------------------------------------------------------------------------
    input wire        txq_empty,
    input wire        ins_valid,
    input wire        port_chunk_pend,
    input wire        pif_idle,
    input wire        urgent_active,
    input wire        disp_rd_pend,
    input wire [ 1:0] urgency_level,
    input wire        ref_mreq_valid,
    input wire        cal_mreq_valid,
    input wire        cal_wake,
    input wire        seq_busy,
    input wire [15:0] sched_bank_open,
    input wire        slot_valid,
    input wire [ 4:0] slot_op,
    input wire        slot_maint,
    input wire [ 1:0] slot_mreq,

    // ------------------------------------------------------------------------
    // Maintenance request
    // ------------------------------------------------------------------------
    output wire        mreq_valid,
    output wire [ 4:0] mreq_op,
    output wire [ 3:0] mreq_bank,
    output wire [ 7:0] mreq_mra,
    output wire [ 7:0] mreq_mrop,
    output wire        mreq_force,
    output wire [15:0] mreq_banks,
    output wire        entry_drop,

    // ------------------------------------------------------------------------
    // Refresh headroom before SRE
    // ------------------------------------------------------------------------
    output wire       ref_prep_req,
    output wire [7:0] ref_prep_win,
    input  wire       ref_prep_done,

    // ------------------------------------------------------------------------
    // Status
    // ------------------------------------------------------------------------
    output wire       pwr_hold,
    output wire       pwr_active,
    output wire       pwr_sr,
    output wire [1:0] st_pstate
);

  mdc_power_netlist u_netlist (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_ctrl       (cfg_ctrl),
      .cfg_pwr0       (cfg_pwr0),
      .cfg_pwr1       (cfg_pwr1),
      .cfg_ref0       (cfg_ref0),
      .tset_txp       (tset_txp),
      .tset_tcke      (tset_tcke),
      .tset_tsr       (tset_tsr),
      .tset_txsr      (tset_txsr),
      .tset_rdly      (tset_rdly),
      .tset_rwin      (tset_rwin),
      .tset_wdly      (tset_wdly),
      .init_done      (init_done),
      .txq_empty      (txq_empty),
      .ins_valid      (ins_valid),
      .port_chunk_pend(port_chunk_pend),
      .pif_idle       (pif_idle),
      .urgent_active  (urgent_active),
      .disp_rd_pend   (disp_rd_pend),
      .urgency_level  (urgency_level),
      .ref_mreq_valid (ref_mreq_valid),
      .cal_mreq_valid (cal_mreq_valid),
      .cal_wake       (cal_wake),
      .seq_busy       (seq_busy),
      .sched_bank_open(sched_bank_open),
      .slot_valid     (slot_valid),
      .slot_op        (slot_op),
      .slot_maint     (slot_maint),
      .slot_mreq      (slot_mreq),
      .mreq_valid     (mreq_valid),
      .mreq_op        (mreq_op),
      .mreq_bank      (mreq_bank),
      .mreq_mra       (mreq_mra),
      .mreq_mrop      (mreq_mrop),
      .mreq_force     (mreq_force),
      .mreq_banks     (mreq_banks),
      .entry_drop     (entry_drop),
      .ref_prep_req   (ref_prep_req),
      .ref_prep_win   (ref_prep_win),
      .ref_prep_done  (ref_prep_done),
      .pwr_hold       (pwr_hold),
      .pwr_active     (pwr_active),
      .pwr_sr         (pwr_sr),
      .st_pstate      (st_pstate)
  );

  // ==========================================================================
  // State read by the checkers and tests
  // ==========================================================================
  // The netlist keeps no net for a flop output, so the state is rebuilt from
  // the flops, whose QN output is the inverse of the state. The state code
  // is the one of mdc_power.
  localparam [3:0] ST_SR_PREP = 4'd5;

  wire [3:0] pwr_state_q = ~{
      u_netlist.\pwr_state_q[3]$_DFF_PN0_ .QN,
      u_netlist.\pwr_state_q[2]$_DFF_PN0_ .QN,
      u_netlist.\pwr_state_q[1]$_DFF_PN0_ .QN,
      u_netlist.\pwr_state_q[0]$_DFF_PN0_ .QN
  };

endmodule
