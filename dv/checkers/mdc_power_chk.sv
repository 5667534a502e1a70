// ============================================================================
// mdc_power_chk.sv : power-state manager request and state assertions
// ============================================================================

module mdc_power_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] pwr_state_q,
    input logic        mreq_valid,
    input logic [ 4:0] mreq_op,
    input logic        entry_drop,
    input logic        pd_lat_ok,
    input logic        sr_lat_ok,
    input logic [15:0] sched_bank_open,
    input logic        txq_empty,
    input logic        ins_valid,
    input logic        port_chunk_pend,
    input logic        urgent_active,
    input logic        disp_rd_pend,
    input logic        ref_mreq_valid,
    input logic        ref_prep_req,
    input logic        ref_prep_done,
    input logic        pwr_hold,
    input logic        slot_valid,
    input logic [ 4:0] slot_op,
    input logic        slot_maint,
    input logic [ 1:0] slot_mreq,
    input logic [ 1:0] st_pstate,
    input logic        init_done,
    input logic        pif_idle,
    input logic        cal_mreq_valid,
    input logic        cal_wake,
    input logic        seq_busy,
    input logic [ 5:0] tset_rdly,
    input logic [ 3:0] tset_rwin,
    input logic [ 5:0] tset_wdly,
    input logic [ 7:0] tset_txp,
    input logic [ 7:0] tset_tcke,
    input logic [ 7:0] tset_tsr,
    input logic [11:0] tset_txsr,
    input logic [31:0] cfg_pwr1,
    input logic [ 1:0] urgency_level,
    input logic [ 9:0] pd_lat_q,
    input logic [12:0] sr_lat_q,
    input logic [15:0] idle_cnt
);

  `include "mdc_defs.vh"

  wire entry_op = (mreq_op == MDC_OP_PREA) || (mreq_op == MDC_OP_PDE) || (mreq_op == MDC_OP_SRE);

  // --------------------------------------------------------------------------
  // Request handshake
  // --------------------------------------------------------------------------
  // The manager's command in the slot register stands for its grant
  wire own_slot = slot_valid && slot_maint && (slot_mreq == 2'(MDC_MREQ_POWER));

  assert property (@(posedge clk) disable iff (!rst_n)
      own_slot |-> $past(mreq_valid) && (slot_op == $past(mreq_op)))
  else $error("power command %0d in the slot without a request", slot_op);

  assert property (@(posedge clk) disable iff (!rst_n)
      mreq_valid |-> (mreq_op inside {MDC_OP_PREA, MDC_OP_PDE, MDC_OP_PDX, MDC_OP_SRE,
                                       MDC_OP_SRX}))
  else $error("power manager requested opcode %0d", mreq_op);

  assert property (@(posedge clk) disable iff (!rst_n) own_slot |-> !mreq_valid)
  else $error("power request held while its command was in the slot");

  assert property (@(posedge clk) disable iff (!rst_n)
      own_slot |=> !mreq_valid || (mreq_op != $past(
      slot_op
  )))
  else $error("power request repeated after its command");

  // Exit requests stay up until issued
  assert property (@(posedge clk) disable iff (!rst_n)
      mreq_valid && (mreq_op inside {MDC_OP_PDX, MDC_OP_SRX}) |=> own_slot ||
      (mreq_valid && (mreq_op == $past(
      mreq_op
  ))))
  else $error("power-state exit request dropped before it was issued");

  // A dropped entry command is not requested again in its slot cycle
  assert property (@(posedge clk) disable iff (!rst_n) entry_drop |-> !mreq_valid)
  else $error("power-state entry requested while its command was dropped");

  assert property (@(posedge clk) disable iff (!rst_n)
      entry_drop |-> (pwr_state_q inside {4'd1, 4'd2, 4'd6, 4'd7}))
  else $error("entry drop raised in power state %0d", pwr_state_q);

  assert property (@(posedge clk) disable iff (!rst_n) entry_drop |=> (pwr_state_q == 4'd0))
  else $error("power manager stayed in its entry after a drop");

  // The registered drop equals the drop formed from the current state and
  // level, so no entry command at a forbidden level escapes it
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_drop == (((pwr_state_q inside {4'd1, 4'd2}) && !pd_lat_ok) ||
                     ((pwr_state_q inside {4'd6, 4'd7}) && !sr_lat_ok)))
  else $error("entry drop %0b in power state %0d against the current level", entry_drop,
              pwr_state_q);

  // --------------------------------------------------------------------------
  // Entry conditions
  // --------------------------------------------------------------------------
  // The port-side terms and the insert strobe are seen one cycle late, and
  // the queue count covers an inserted chunk from then on.
  assert property (@(posedge clk) disable iff (!rst_n)
      mreq_valid && entry_op |-> txq_empty && !$past(
      ins_valid || port_chunk_pend || (urgent_active && disp_rd_pend)
  ))
  else $error("power-state entry requested with work or an urgent read pending");

  a_entry_refresh :
  assert property (@(posedge clk) disable iff (!rst_n) mreq_valid && entry_op |-> !ref_mreq_valid)
  else $error("power-state entry requested while a refresh request was pending");

  c_entry_refresh :
  cover property (@(posedge clk) disable iff (!rst_n)
      (pwr_state_q == 4'd6) && ref_mreq_valid && !port_chunk_pend);

  assert property (@(posedge clk) disable iff (!rst_n)
      mreq_valid && (mreq_op == MDC_OP_SRE) |-> ref_prep_req && ref_prep_done)
  else $error("SRE requested before the refresh debt was paid");

  assert property (@(posedge clk) disable iff (!rst_n)
      own_slot && (slot_op inside {MDC_OP_PDE, MDC_OP_SRE}) |-> $past(sched_bank_open) == 16'd0)
  else $error("power-state entry granted with a bank open");

  // --------------------------------------------------------------------------
  // Wake latency against PWR1
  // --------------------------------------------------------------------------
  function automatic int wake_charge(int enter, int exit_wait);
    int exit_by = (enter + 4 > 10) ? enter + 4 : 10;
    return (exit_by + exit_wait > 14) ? exit_by + exit_wait : 14;
  endfunction

  wire [7:0] lat_level = cfg_pwr1[8*urgency_level+:8];
  int        pd_wake;
  int        sr_wake;
  bit        pd_allowed;
  bit        sr_allowed;

  always_comb begin
    pd_wake    = wake_charge(int'(tset_tcke), int'(tset_txp));
    sr_wake    = wake_charge(int'(tset_tsr), int'(tset_txsr));
    pd_allowed = (lat_level == 8'hFF) || (pd_wake <= 16 * int'(lat_level));
    sr_allowed = (lat_level == 8'hFF) || (sr_wake <= 16 * int'(lat_level));
  end

  // A change of the level or of PWR1 in cycle u holds off entry commands
  // from cycle u+1, so the command in the slot answers to the cycle before.
  a_pde_wake :
  assert property (@(posedge clk) disable iff (!rst_n)
      own_slot && (slot_op == MDC_OP_PDE) |-> $past(pd_allowed))
  else $error("PDE with wake latency %0d over LAT_U%0d of 0x%02h", $past(pd_wake), $past(urgency_level),
              $past(lat_level));

  a_sre_wake :
  assert property (@(posedge clk) disable iff (!rst_n)
      own_slot && (slot_op == MDC_OP_SRE) |-> $past(sr_allowed))
  else $error("SRE with wake latency %0d over LAT_U%0d of 0x%02h", $past(sr_wake), $past(urgency_level),
              $past(lat_level));

  // The registered latencies follow the active set before the next entry
  a_wake_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      mreq_valid && entry_op |-> (int'(pd_lat_q) == pd_wake) && (int'(sr_lat_q) == sr_wake))
  else $error("wake latencies %0d and %0d registered, %0d and %0d in the active set", pd_lat_q, sr_lat_q,
              pd_wake, sr_wake);

  // --------------------------------------------------------------------------
  // State invariants
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n) pwr_state_q <= 4'd9)
  else $error("power state %0d out of range", pwr_state_q);

  assert property (@(posedge clk) disable iff (!rst_n) st_pstate != 2'd3)
  else $error("PSTATE holds the reserved value");

  assert property (@(posedge clk) disable iff (!rst_n)
      (st_pstate != 2'd0) && !(slot_valid && (slot_op inside {MDC_OP_PDX, MDC_OP_SRX})) |->
      pwr_hold)
  else $error("traffic released inside a power state");

  assert property (@(posedge clk) disable iff (!rst_n)
      (st_pstate == 2'd2) && !(slot_valid && (slot_op == MDC_OP_SRX)) |-> ref_prep_req)
  else $error("refresh headroom request dropped in self-refresh");

  assert property (@(posedge clk) disable iff (!rst_n)
      slot_valid && (slot_op inside {MDC_OP_PDE, MDC_OP_SRE}) |-> (st_pstate != 2'd0))
  else $error("PSTATE not set in the entry cycle");

  // --------------------------------------------------------------------------
  // Idle time
  // --------------------------------------------------------------------------
  // Reference count from the causes that restart the idle time. Only traffic,
  // a handshake, a switch or reset state may restart it.
  logic        ref_ins_q;
  logic        ref_port_q;
  int          ref_data_q;
  logic [15:0] ref_idle_q;

  wire         ref_traffic_slot = slot_valid && !slot_maint;
  wire         ref_flight = ref_traffic_slot || (ref_data_q > 0);
  wire         ref_restart = !txq_empty || ref_ins_q || ref_port_q || ref_flight || cal_wake ||
      seq_busy || !init_done;

  // Data time after a traffic column command, in programmed values
  function automatic int data_time();
    if (ref_traffic_slot && (slot_op == MDC_OP_RD)) return int'(tset_rdly) + int'(tset_rwin) + 1;
    if (ref_traffic_slot && (slot_op inside {MDC_OP_WR, MDC_OP_MWR})) return int'(tset_wdly) + 1;
    return 0;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_ins_q  <= 1'b0;
      ref_port_q <= 1'b0;
      ref_data_q <= 0;
      ref_idle_q <= '0;
    end else begin
      ref_ins_q  <= ins_valid;
      ref_port_q <= port_chunk_pend;
      ref_data_q <= (data_time() > ref_data_q - 1) ? data_time() : ((ref_data_q > 0) ? ref_data_q - 1 : 0);
      if (ref_restart) ref_idle_q <= '0;
      else if (ref_idle_q != 16'hFFFF) ref_idle_q <= ref_idle_q + 16'd1;
    end
  end

  a_idle_count :
  assert property (@(posedge clk) disable iff (!rst_n) idle_cnt == ref_idle_q)
  else $error("idle time %0d, expected %0d", idle_cnt, ref_idle_q);

  a_idle_maint :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ref_restart && (ref_mreq_valid || cal_mreq_valid || (slot_valid && slot_maint) || !pif_idle) &&
      (idle_cnt != 16'hFFFF) |=> idle_cnt == $past(
      idle_cnt
  ) + 16'd1)
  else $error("idle time restarted by a maintenance request or command");

  c_idle_maint_slot :
  cover property (@(posedge clk) disable iff (!rst_n)
      (idle_cnt != 16'd0) && slot_valid && slot_maint &&
      (slot_op inside {MDC_OP_REFAB, MDC_OP_REFPB, MDC_OP_PDX}));

  a_entry_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      mreq_valid && entry_op |-> !cal_mreq_valid && !ref_restart)
  else $error("power-state entry requested while the channel was not quiet");

endmodule

bind mdc_power mdc_power_chk u_power_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .pwr_state_q    (pwr_state_q),
    .mreq_valid     (mreq_valid),
    .mreq_op        (mreq_op),
    .entry_drop     (entry_drop),
    .pd_lat_ok      (pd_lat_ok),
    .sr_lat_ok      (sr_lat_ok),
    .sched_bank_open(sched_bank_open),
    .txq_empty      (txq_empty),
    .ins_valid      (ins_valid),
    .port_chunk_pend(port_chunk_pend),
    .urgent_active  (urgent_active),
    .disp_rd_pend   (disp_rd_pend),
    .ref_mreq_valid (ref_mreq_valid),
    .ref_prep_req   (ref_prep_req),
    .ref_prep_done  (ref_prep_done),
    .pwr_hold       (pwr_hold),
    .slot_valid     (slot_valid),
    .slot_op        (slot_op),
    .slot_maint     (slot_maint),
    .slot_mreq      (slot_mreq),
    .st_pstate      (st_pstate),
    .init_done      (init_done),
    .pif_idle       (pif_idle),
    .cal_mreq_valid (cal_mreq_valid),
    .cal_wake       (cal_wake),
    .seq_busy       (seq_busy),
    .tset_rdly      (tset_rdly),
    .tset_rwin      (tset_rwin),
    .tset_wdly      (tset_wdly),
    .tset_txp       (tset_txp),
    .tset_tcke      (tset_tcke),
    .tset_tsr       (tset_tsr),
    .tset_txsr      (tset_txsr),
    .cfg_pwr1       (cfg_pwr1),
    .urgency_level  (urgency_level),
    .pd_lat_q       (pwr_pd_lat_q),
    .sr_lat_q       (pwr_sr_lat_q),
    .idle_cnt       (pwr_idle_cnt_q)
);

// ----------------------------------------------------------------------------
// Entry bounds, counted from the cycle in which the idle time reaches its
// threshold. The bound from the last traffic command adds D, which is
// checked at the start of the count.
// ----------------------------------------------------------------------------
module mdc_power_bound_chk (
    input logic              clk,
    input logic              rst_n,
    input logic       [31:0] cfg_ctrl,
    input logic       [31:0] cfg_ref0,
    input logic       [31:0] cfg_ref1,
    input logic       [31:0] cfg_ref_rate,
    input logic       [31:0] cfg_pwr0,
    input logic       [31:0] cfg_cal0,
    input logic      [511:0] tset_active,
    input logic              slot_valid,
    input logic       [ 4:0] slot_op,
    input logic              slot_maint,
    input logic       [15:0] idle_cnt,
    input logic              pd_lat_ok,
    input logic              sr_lat_ok,
    input logic              urgent_pend,
    input logic              idle_restart,
    input logic              flight_only,
    input logic signed [7:0] ref_debt
);

  `include "mdc_defs.vh"
  `include "mdc_regmap.vh"
  `include "mdc_tset.vh"

  function automatic int field(int lsb, int width);
    return int'((tset_active >> lsb) & ((512'd1 << width) - 1));
  endfunction

  function automatic int max2(int a, int b);
    return (a > b) ? a : b;
  endfunction

  // --------------------------------------------------------------------------
  // Terms of the bound
  // --------------------------------------------------------------------------
  int d_term, p_term, f_term, z_term, m_term, w_sr, w_pd, w_full, refi_min, tick;

  always_comb begin
    int close_wait;
    int close_all;
    int close_out;
    int emin;
    int refi;
    tick = max2(field(TS_TICK_LSB, TS_TICK_W), 1);
    d_term = max2(field(TS_RDLY_LSB, TS_RDLY_W) + field(TS_RWIN_LSB, TS_RWIN_W),
                  field(TS_WDLY_LSB, TS_WDLY_W)) + 2;
    p_term = max2(field(TS_TCKE_LSB, TS_TCKE_W) + field(TS_TXP_LSB, TS_TXP_W),
                  field(TS_TRPAB_LSB, TS_TRPAB_W));

    // Close-out C of section 12.8, twice Cab and the join cycles
    close_wait = max2(max2(max2(field(TS_TRAS_LSB, TS_TRAS_W), field(TS_TRTP_LSB, TS_TRTP_W)),
                           field(TS_TWTP_LSB, TS_TWTP_W)),
                      max2(field(TS_TRDAACT_LSB, TS_TRDAACT_W), field(TS_TWRAACT_LSB, TS_TWRAACT_W)));
    close_wait = max2(close_wait, max2(field(TS_TZQLAT_LSB, TS_TZQLAT_W), field(TS_TMRD_LSB, TS_TMRD_W)));
    close_all = close_wait + field(TS_TPPD_LSB, TS_TPPD_W) +
        max2(field(TS_TRPAB_LSB, TS_TRPAB_W), field(TS_TRPPB_LSB, TS_TRPPB_W));
    close_out = 2 * close_all + 8;

    if (!cfg_ctrl[CTRL_REF_EN]) f_term = 0;
    else if (cfg_ctrl[CTRL_REF_PB])
      f_term = field(TS_TRPPB_LSB, TS_TRPPB_W) +
          max2(field(TS_TRFCPB_LSB, TS_TRFCPB_W), field(TS_TPBR2PBR_LSB, TS_TPBR2PBR_W)) + 8;
    else f_term = field(TS_TRPAB_LSB, TS_TRPAB_W) + field(TS_TRFCAB_LSB, TS_TRFCAB_W) + close_out + 8;
    z_term = cfg_ctrl[CTRL_ZQ_EN] ?
        field(TS_TZQCAL_LSB, TS_TZQCAL_W) + field(TS_TZQLAT_LSB, TS_TZQLAT_W) + 8 : 0;
    m_term = cfg_ref1[REF_MR4_EN] ?
        max2(field(TS_TMRD_LSB, TS_TMRD_W),
             field(TS_RDLY_LSB, TS_RDLY_W) + field(TS_RWIN_LSB, TS_RWIN_W) + 8) : 0;
    w_sr = p_term + 3 * f_term + z_term + m_term + 16;
    w_pd = field(TS_TRPAB_LSB, TS_TRPAB_W) + 2 * f_term + z_term + m_term + 16;
    w_full = d_term + w_sr;

    // Shortest refresh interval of the programming condition
    emin = 4;
    if (cfg_ref1[REF_MR4_EN])
      for (int c = 0; c < 8; c++) emin = (max2(int'(cfg_ref_rate[4*c+:4]), 1) < emin) ?
          max2(int'(cfg_ref_rate[4*c+:4]), 1) : emin;
    refi = cfg_ctrl[CTRL_REF_PB] ? field(TS_REFIPB_LSB, TS_REFIPB_W) :
        field(TS_REFIAB_LSB, TS_REFIAB_W);
    refi_min = max2((refi * emin) / 4, 1) * tick;
  end

  wire in_scope = (!cfg_ctrl[CTRL_REF_EN] || (w_full < refi_min)) &&
      (!cfg_ctrl[CTRL_ZQ_EN] || (w_full < int'(cfg_cal0[CAL_PERIOD_LSB+:16]) * tick)) &&
      (!cfg_ref1[REF_MR4_EN] || (w_full < int'(cfg_ref1[REF_MR4_PERIOD_LSB+:16]) * tick));

  wire [15:0] pd_idle = cfg_pwr0[15:0];
  wire [15:0] sr_idle = cfg_pwr0[31:16];

  // Pull-in ahead of the entry
  // An idle channel pulls refreshes in once its idle time passes REF0.IDLE,
  // until the debt reaches -PULLIN, and the bounds do not count those
  // refreshes. A bound therefore holds only where the debt is at -PULLIN, or
  // REF0.IDLE is not below the threshold, when the idle time reaches it. With
  // CTRL.REF_EN at 0 nothing is pulled in.
  wire [3:0] ref_pullin = cfg_ref0[REF_PULLIN_LSB+:4];
  wire [7:0] ref_idle = cfg_ref0[REF_IDLE_LSB+:8];
  wire pull_done = !cfg_ctrl[CTRL_REF_EN] || (int'(ref_debt) == -int'(ref_pullin));
  wire pull_sr_ok = (ref_debt <= 0) && (pull_done || ({8'd0, ref_idle} >= sr_idle));
  wire pull_pd_ok = (ref_debt <= 0) && (pull_done || ({8'd0, ref_idle} >= pd_idle));
  wire sr_allowed = cfg_ctrl[CTRL_SR_EN] && sr_lat_ok;
  wire pd_only = cfg_ctrl[CTRL_PD_EN] && pd_lat_ok && !sr_allowed;

  // --------------------------------------------------------------------------
  // Count from the threshold to the entry command
  // --------------------------------------------------------------------------
  // Armed at every restart of the idle time, and disarmed for good until the
  // next restart once a condition of the bound fails.
  logic   armed_sr_q;
  logic   armed_pd_q;
  logic   run_sr_q;
  logic   run_pd_q;
  int     wait_q;
  longint cycle_q;
  longint traffic_q;
  logic   flight_cause_q;

  wire traffic_slot = slot_valid && !slot_maint;
  wire restart = (idle_cnt == 16'd0);
  wire slot_sre = slot_valid && (slot_op == MDC_OP_SRE);
  wire slot_pde = slot_valid && (slot_op == MDC_OP_PDE);
  wire start_sr = armed_sr_q && !run_sr_q && (idle_cnt >= sr_idle) && pull_sr_ok;
  wire start_pd = armed_pd_q && !run_pd_q && (idle_cnt >= pd_idle) && pull_pd_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_sr_q <= 1'b0;
      armed_pd_q <= 1'b0;
      run_sr_q   <= 1'b0;
      run_pd_q   <= 1'b0;
      wait_q     <= 0;
      cycle_q    <= 0;
      traffic_q  <= 0;
      flight_cause_q <= 1'b0;
    end else begin
      cycle_q <= cycle_q + 1;
      flight_cause_q <= flight_only;
      if (traffic_slot) traffic_q <= cycle_q;
      wait_q <= wait_q + 1;
      if (restart) begin
        armed_sr_q <= 1'b1;
        armed_pd_q <= 1'b1;
        run_sr_q   <= 1'b0;
        run_pd_q   <= 1'b0;
      end else begin
        if (!sr_allowed || urgent_pend || !in_scope || slot_sre ||
            (!run_sr_q && (idle_cnt >= sr_idle) && !pull_sr_ok))
          armed_sr_q <= 1'b0;
        if (!pd_only || urgent_pend || !in_scope || slot_pde ||
            (!run_pd_q && (idle_cnt >= pd_idle) && !pull_pd_ok))
          armed_pd_q <= 1'b0;
        if (start_sr || start_pd) wait_q <= 1;
        if (start_sr) run_sr_q <= 1'b1;
        if (start_pd) run_pd_q <= 1'b1;
      end
    end
  end

  a_sre_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_sr_q && run_sr_q && sr_allowed && !urgent_pend && in_scope |-> wait_q <= w_sr)
  else $error("no SRE within %0d cycles of the idle time reaching SR_IDLE", w_sr);

  a_pde_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_pd_q && run_pd_q && pd_only && !urgent_pend && in_scope |-> wait_q <= w_pd)
  else $error("no PDE within %0d cycles of the idle time reaching PD_IDLE", w_pd);

  // The idle time starts no later than D after the last traffic command,
  // checked where the data in flight was the last cause of a restart
  a_idle_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      restart && !idle_restart && flight_cause_q |-> cycle_q - traffic_q <= longint'(d_term))
  else $error("idle time started %0d cycles after the last traffic command, D is %0d",
              cycle_q - traffic_q, d_term);

  c_sre_bound :
  cover property (@(posedge clk) disable iff (!rst_n) run_sr_q && armed_sr_q && slot_sre);

endmodule

bind mdc_chan mdc_power_bound_chk u_power_bound_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .cfg_ctrl    (cfg_ctrl),
    .cfg_ref0    (cfg_ref0),
    .cfg_ref1    (cfg_ref1),
    .cfg_ref_rate(cfg_ref_rate),
    .cfg_pwr0    (cfg_pwr0),
    .cfg_cal0    (cfg_cal0),
    .tset_active (tset_active),
    .slot_valid  (slot_valid),
    .slot_op     (slot_op),
    .slot_maint  (slot_maint),
    .idle_cnt    (u_power.pwr_idle_cnt_q),
    .pd_lat_ok   (u_power.pd_lat_ok),
    .sr_lat_ok   (u_power.sr_lat_ok),
    .urgent_pend (u_power.urgent_pend),
    .idle_restart(u_power.idle_restart),
    .flight_only (u_power.traffic_flight && !u_power.traffic_now && !u_power.cal_wake &&
                  !u_power.seq_busy && u_power.init_done),
    .ref_debt    (u_refresh.ref_debt_q)
);
