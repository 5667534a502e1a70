// ============================================================================
// mdc_tests_refwin.svh : refresh headroom against windows and calibration
// ============================================================================

  // ==========================================================================
  // Refresh, calibration and training events at the ports
  // ==========================================================================
  bit        vt_rw_on;
  int        vt_rw_refpb_n  [2];
  int        vt_rw_refab_n  [2];
  int        vt_rw_zqs_n    [2];
  longint    vt_rw_refpb_t  [2];
  longint    vt_rw_train_t  [2];
  bit        vt_rw_train_q  [2];
  longint    vt_rw_upd_t    [2];
  bit        vt_rw_upd_q    [2];

  // Refresh steps after an accepted switch, per channel
  bit        vt_rw_watch    [2];
  longint    vt_rw_watch_from;
  int        vt_rw_open     [2];
  longint    vt_rw_open_t   [2];
  int        vt_rw_steps    [2];
  int        vt_rw_lost;

  function automatic void vt_rw_reset();
    for (int ch = 0; ch < 2; ch++) begin
      vt_rw_refpb_n[ch] = 0;
      vt_rw_refab_n[ch] = 0;
      vt_rw_zqs_n[ch]   = 0;
      vt_rw_refpb_t[ch] = -1;
      vt_rw_train_t[ch] = -1;
      vt_rw_train_q[ch] = 1'b0;
      vt_rw_upd_t[ch]   = -1;
      vt_rw_upd_q[ch]   = 1'b0;
      vt_rw_watch[ch]   = 1'b0;
      vt_rw_open[ch]    = -1;
      vt_rw_steps[ch]   = 0;
    end
    vt_rw_lost = 0;
  endfunction

  // A PRE after the switch is accepted starts or continues a refresh, whose
  // REFPB should follow before another pair is touched and before the switch
  // PREA (section 12.3). Traffic commands stop at the acceptance, and the
  // watch starts a few cycles later, once no traffic PRE can be in the slot.
  // At the ports a forced PRE cannot be told from the PRE of a refresh that
  // is withdrawn legally, so a PRE without its REFPB is reported here, and
  // the block's refresh checker judges it.
  function automatic void vt_rw_step(int ch, bit [4:0] op, bit [3:0] bank);
    int pair = int'(bank[2:0]);
    if (!vt_rw_watch[ch] || vt_cycle < vt_rw_watch_from) return;
    case (op)
      MDC_OP_PRE: begin
        if (vt_rw_open[ch] >= 0 && vt_rw_open[ch] != pair) begin
          vt_rw_lost++;
          $display("NOTE %s: %s", vt_name, $sformatf("channel %0d: PRE of bank %0d at cycle %0d while the refresh of pair %0d, precharged at cycle %0d, has no REFPB",
                            ch, bank, vt_cycle, vt_rw_open[ch], vt_rw_open_t[ch]));
        end
        if (vt_rw_open[ch] < 0) vt_rw_open_t[ch] = vt_cycle;
        vt_rw_open[ch] = pair;
        vt_rw_steps[ch]++;
      end
      MDC_OP_REFPB: begin
        if (vt_rw_open[ch] >= 0 && vt_rw_open[ch] != pair) begin
          vt_rw_lost++;
          $display("NOTE %s: %s", vt_name, $sformatf("channel %0d: REFPB of pair %0d at cycle %0d after a refresh PRE of pair %0d at cycle %0d",
                            ch, pair, vt_cycle, vt_rw_open[ch], vt_rw_open_t[ch]));
        end
        vt_rw_open[ch] = -1;
      end
      MDC_OP_PREA: begin
        if (vt_rw_open[ch] >= 0) begin
          vt_rw_lost++;
          $display("NOTE %s: %s", vt_name, $sformatf("channel %0d: switch PREA at cycle %0d, the refresh PRE of pair %0d at cycle %0d has no REFPB",
                            ch, vt_cycle, vt_rw_open[ch], vt_rw_open_t[ch]));
        end
        vt_rw_open[ch]  = -1;
        vt_rw_watch[ch] = 1'b0;
      end
      default: ;
    endcase
  endfunction

  always @(posedge clk) begin
    if (vt_rw_on && rst_n) begin
      for (int ch = 0; ch < 2; ch++) begin
        if (phy_cmd_valid[ch]) begin
          bit [4:0] op;
          op = phy_cmd_op[5*ch+:5];
          if (op == MDC_OP_REFPB) begin
            vt_rw_refpb_n[ch]++;
            vt_rw_refpb_t[ch] = vt_cycle;
          end
          if (op == MDC_OP_REFAB) vt_rw_refab_n[ch]++;
          if (op == MDC_OP_ZQS) vt_rw_zqs_n[ch]++;
          vt_rw_step(ch, op, phy_cmd_bank[4*ch+:4]);
        end
        if (phy_train_start[ch] && !vt_rw_train_q[ch]) vt_rw_train_t[ch] = vt_cycle;
        if (phy_upd_ack[ch] && !vt_rw_upd_q[ch]) vt_rw_upd_t[ch] = vt_cycle;
        vt_rw_train_q[ch] = phy_train_start[ch];
        vt_rw_upd_q[ch]   = phy_upd_ack[ch];
      end
    end
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic int vt_rw_tick(mdc_timing_set s);
    return (s.tick == 0) ? 1 : int'(s.tick);
  endfunction

  function automatic int vt_rw_max(int a, int b);
    return (a > b) ? a : b;
  endfunction

  // Time to pay a window's headroom, in cycles. The spacing T of two forced
  // REFPB commands is max(tpbR2pbR, Cpb) and the engine's 8 cycles (section
  // 12.8). Headroom stops at -PULLIN at the latest (section 12.4), so from a
  // debt of POSTPONE the engine pays at most POSTPONE+PULLIN refreshes net,
  // plus one per pair for the ages of the window and one for a withdrawal.
  // Dues keep coming at one per interval L, so n refreshes net take
  // n*T*L/(L-T) cycles.
  function automatic int vt_rw_headroom_bound(mdc_timing_set s, int postpone, int pullin);
    int t = vt_rw_max(int'(s.tpbr2pbr), vt_rw_closeout(s, vt_cfg.ctrl[CTRL_REFPB_FAW])) + 8;
    int l = int'(s.refipb) * vt_rw_tick(s);
    int n = postpone + pullin + 8 + 1;
    if (l <= t) return 1000000;
    return (n * t * l) / (l - t) + 1;
  endfunction

  // The switch after its headroom: tRPab, the MRW list, the PHY and clock
  // manager handshakes (40 cycles at most in the clock manager model), tFC
  // of the target and the overhead limit of section 13.3
  function automatic int vt_rw_sequence_bound(mdc_timing_set from, mdc_timing_set target);
    int mrw = vt_rw_max(vt_rw_max(int'(from.tmrw), int'(from.tmrd)), 2);
    return int'(from.trpab) + (int'(from.mr_count) + 2) * mrw + int'(g_phy[0].u_phy.freq_ack_delay) + 2 + 40 +
           vt_rw_max(int'(target.tfc), 6) + 64;
  endfunction

  // STATUS.REF_UNMET after the condition has been evaluated (section 12.8).
  // A channel outside the condition may miss a deadline, so its deadline
  // check is relaxed; inside it every deadline is checked.
  task automatic vt_rw_unmet(output bit [1:0] unmet);
    bit [31:0] status;
    vt_cycles(40);
    vt_reg_rd(REG_STATUS, status);
    unmet = status[STATUS_REF_UNMET_LSB+:2];
    $display("RESULT %s: STATUS.REF_UNMET %b", vt_name, unmet);
    for (int ch = 0; ch < 2; ch++)
      if (unmet[ch]) vt_dev(ch).stop_refresh_check("STATUS.REF_UNMET reports the programming (section 12.8)");
  endtask

  // One-chunk writes then reads on both channels, checked by the reference
  // model
  task automatic vt_rw_data_check(int count);
    for (int i = 0; i < count; i++)
      for (int ch = 0; ch < 2; ch++)
        void'(vt_rv_write(ch, ch, 4'(i % 16), 16'(300 + i), 6'(i % 64), i % 8));
    vt_wait_idle(100000, "writes after the window");
    for (int i = 0; i < count; i++)
      for (int ch = 0; ch < 2; ch++)
        void'(vt_rv_read(ch, ch, 4'(i % 16), 16'(300 + i), 6'(i % 64), i % 8));
    vt_wait_idle(100000, "reads after the window");
  endtask

  // ==========================================================================
  // Per-bank window longer than the pairs' ages allow
  // ==========================================================================
  // REFIPB 3 at TICK 30 (90 cycles) with POSTPONE 0 lets a pair go eight
  // intervals unrefreshed. A window of five intervals leaves three, in which
  // all eight pairs would need a REFPB, and eight REFPB commands take seven
  // tpbR2pbR. The programming is inside the per-bank and window rows of
  // section 12.8 as written, so either the switch completes with every
  // deadline met, or STATUS.REF_UNMET reports it before the switch and the
  // switch still completes (sections 12.4 and 13). The channels are idle.
  localparam bit [31:0] VT_RW_REF0_WIN = {16'd0, 8'd32, 4'd8, 4'd0};

  task automatic vt_rw_window_start(bit [31:0] maint_win, output bit [1:0] unmet);
    vt_ts[0].refipb = 3;
    vt_cfg.ctrl = vt_fw_bit(CTRL_REF_EN) | vt_fw_bit(CTRL_REF_PB);
    vt_cfg.ref0 = VT_RW_REF0_WIN;
    vt_fw_start(0);
    vt_reg_wr(REG_MAINT_WIN, maint_win);
    vt_rw_reset();
    vt_rw_on = 1'b1;
    vt_rw_unmet(unmet);
    vt_cycles(12 * int'(vt_ts[0].refipb) * vt_rw_tick(vt_ts[0]));
  endtask

  task automatic vt_test_rw_switch_window();
    bit [31:0] status;
    bit [1:0]  unmet;
    int        bound;
    int        refs [2];
    longint    accept;
    vt_rw_window_start({8'd0, 8'd1, 8'd1, 8'd5}, unmet);
    bound = vt_rw_headroom_bound(vt_ts[0], 0, 8) + vt_rw_sequence_bound(vt_ts[0], vt_ts[1]);
    for (int ch = 0; ch < 2; ch++) refs[ch] = vt_rw_refpb_n[ch];
    $display("NOTE %s: FSP_SWITCH to set point 1 at cycle %0d, SWITCH_WIN 5, POSTPONE 0, PULLIN 8, bound %0d cycles",
             vt_name, vt_cycle, bound);
    vt_fw_expect = 1'b1;
    vt_reg_wr(REG_FSP_SWITCH, 32'd1);
    accept = vt_cycle;
    do vt_reg_rd(REG_STATUS, status); while (status[STATUS_SWITCH_BUSY] && vt_cycle - accept < longint'(bound));
    $display("RESULT %s: SWITCH_BUSY %0d after %0d cycles, %0d and %0d REFPB since the request, bound %0d cycles",
             vt_name, status[STATUS_SWITCH_BUSY], vt_cycle - accept, vt_rw_refpb_n[0] - refs[0],
             vt_rw_refpb_n[1] - refs[1], bound);
    if (status[STATUS_SWITCH_BUSY]) begin
      vt_fail($sformatf("the switch did not complete within %0d cycles (sections 12.4 and 13), REF_UNMET %b", bound,
                        unmet));
      $fatal(1, "%s: switch did not complete", vt_name);
    end
    if (status[STATUS_ACTIVE_FSP_LSB+:2] != 2'd1) vt_fail("STATUS.ACTIVE_FSP is not 1 after the switch");
    vt_cycles(20 * int'(vt_ts[1].refipb) * vt_rw_tick(vt_ts[1]));
    vt_rw_data_check(16);
    vt_fw_summary(1);
    vt_finish();
  endtask

  // The same programming for a PHY update window, which asks for one refresh
  // more than UPD_WIN (section 12.4): UPD_WIN 4 asks for five intervals.
  task automatic vt_test_rw_update_window();
    bit [1:0] unmet;
    int       bound;
    int       refs;
    longint   start;
    vt_rw_window_start({8'd0, 8'd4, 8'd1, 8'd1}, unmet);
    bound = vt_rw_headroom_bound(vt_ts[0], 0, 8) + 200;
    refs  = vt_rw_refpb_n[0];
    start = vt_cycle;
    $display("NOTE %s: update requested on channel 0 at cycle %0d, UPD_WIN 4, POSTPONE 0, PULLIN 8, bound %0d cycles",
             vt_name, vt_cycle, bound);
    g_phy[0].u_phy.request_update(40);
    while (vt_rw_upd_t[0] < 0 && vt_cycle - start < longint'(bound)) @(posedge clk);
    $display("RESULT %s: phy_upd_ack %s after %0d cycles, %0d REFPB since the request, bound %0d cycles", vt_name,
             (vt_rw_upd_t[0] < 0) ? "not raised" : "raised", vt_cycle - start, vt_rw_refpb_n[0] - refs, bound);
    if (vt_rw_upd_t[0] < 0) begin
      vt_fail($sformatf("the update window did not open within %0d cycles (sections 4.7 and 12.4), REF_UNMET %b", bound,
                        unmet));
      $fatal(1, "%s: update window did not open", vt_name);
    end
    vt_cycles(20 * int'(vt_ts[0].refipb) * vt_rw_tick(vt_ts[0]));
    vt_rw_data_check(16);
    vt_finish();
  endtask

  // ==========================================================================
  // Per-bank switch window ending just before a due
  // ==========================================================================
  // POSTPONE 2, SWITCH_WIN 2 and an interval L of 7 ticks (350 ns). Traffic
  // goes to the two banks of one pair only. Every other pair is refreshed at
  // its due, so the busy pair is the last of each round and is refreshed only
  // at its deadline (section 12.3). A round waits for the REFPB that leaves
  // the busy pair alone in its round and writes FSP_SWITCH a swept number of
  // cycles later, steered so that the PREA comes a few tens of ns before a
  // due with the headroom paid. The clock manager's delay is then set so that
  // the window lasts 2L less a small slack and ends shortly before the third
  // due. The first command after the window is an ACT to the busy pair, so a
  // REFPB of that pair waits for the row's close-out Cpb (section 12.8).
  // tRAS is raised to 80 ns so that Cpb is longer than the gap between the
  // window's end and the third due over most of the sweep.
  //
  // The switch asks one refresh more than SWITCH_WIN (section 12.4), so the
  // window opens with the debt at most POSTPONE - SWITCH_WIN - 1 and the debt
  // stays within POSTPONE past the third due. Dues come from the device
  // model, which counts each one at the latest tick phase allowed (section
  // 12.6), so its debt is never above the engine's.
  //
  // Set point 1 runs the clock and timing of set point 0, so that the window
  // from the PREA to the end of tFC after the swap (step 11 of section 13.1)
  // depends only on the clock manager's delay. The first round measures the
  // part of the window after the PHY handshake starts, with a delay of 20
  // cycles.
  localparam int VT_RW_DEBT_WIN    = 2;
  localparam int VT_RW_DEBT_TRAS   = 48;
  localparam int VT_RW_LEAD_FIRST  = 12;
  localparam int VT_RW_LEAD_STEP   = 5;
  localparam int VT_RW_LEAD_COUNT  = 10;
  localparam int VT_RW_SLACK_STEP  = 3;
  localparam int VT_RW_DEBT_ROUNDS = 3 * VT_RW_LEAD_COUNT;
  localparam int VT_RW_DEBT_REACH  = 12;

  // Round state of channel 0 at the ports
  int        vt_rw_busy_pair;
  bit  [7:0] vt_rw_round;
  longint    vt_rw_alone_t;
  bit [15:0] vt_rw_row        [2];
  bit        vt_rw_traffic_on;

  // Dues, debt and commands around a switch window
  bit        vt_rw_debt_on;
  longint    vt_rw_due_t      [$];
  longint    vt_rw_due_seen;
  int        vt_rw_prea_debt;
  bit        vt_rw_debt_watch;
  int        vt_rw_debt_max;
  longint    vt_rw_after_from;
  longint    vt_rw_first_t;
  bit  [4:0] vt_rw_first_op;
  bit  [3:0] vt_rw_first_bank;
  longint    vt_rw_ref_after_t;
  int        vt_rw_ref_after_pair;

  function automatic void vt_rw_debt_command(bit [4:0] op, bit [3:0] bank);
    int pair = int'(bank[2:0]);
    if (op == MDC_OP_REFPB) begin
      if (pair == vt_rw_busy_pair) vt_rw_round = '0;
      else if (!vt_rw_round[pair]) begin
        vt_rw_round[pair] = 1'b1;
        if ((vt_rw_round | (8'd1 << vt_rw_busy_pair)) == 8'hFF) vt_rw_alone_t = vt_cycle;
      end
    end
    if (vt_rw_after_from >= 0 && vt_cycle >= vt_rw_after_from) begin
      if (vt_rw_first_t < 0) begin
        vt_rw_first_t    = vt_cycle;
        vt_rw_first_op   = op;
        vt_rw_first_bank = bank;
      end
      if (op == MDC_OP_REFPB && vt_rw_ref_after_t < 0) begin
        vt_rw_ref_after_t    = vt_cycle;
        vt_rw_ref_after_pair = pair;
      end
    end
  endfunction

  always @(posedge clk)
    if (vt_rw_debt_on && rst_n && phy_cmd_valid[0]) vt_rw_debt_command(phy_cmd_op[4:0], phy_cmd_bank[3:0]);

  // The model has taken the edge before each falling edge, so a due is
  // logged with the cycle of that edge. The debt at a PREA is taken before
  // the edge that issues it, because a due in the PREA's own cycle is covered
  // by the refresh asked beyond SWITCH_WIN.
  always @(negedge clk) begin
    if (vt_rw_debt_on && rst_n) begin
      if (vt_dev(0).ref_due != vt_rw_due_seen) begin
        vt_rw_due_seen = vt_dev(0).ref_due;
        vt_rw_due_t.push_back(vt_cycle - 1);
        if (vt_rw_due_t.size() > 16) void'(vt_rw_due_t.pop_front());
      end
      if (phy_cmd_valid[0] && phy_cmd_op[4:0] == MDC_OP_PREA) begin
        vt_rw_prea_debt  = vt_hr_debt(0);
        vt_rw_debt_max   = vt_rw_prea_debt;
        vt_rw_debt_watch = 1'b1;
      end
      if (vt_rw_debt_watch && vt_hr_debt(0) > vt_rw_debt_max) vt_rw_debt_max = vt_hr_debt(0);
    end
  end

  // Reads and writes to the two banks of the busy pair, one row each
  task automatic vt_rw_pair_traffic(int p);
    mdc_addr_map map = get_ref().map;
    int          len = (32 / PORT_BYTES[p]) - 1;
    int          side = p % 2;
    while (vt_rw_traffic_on) begin
      if (get_agent(p).outstanding() < 12) begin
        bit [3:0]  bank = 4'(vt_rw_busy_pair + 8 * side);
        bit [31:0] addr = 32'(map.encode(0, bank, vt_rw_row[side], 6'($urandom_range(63))));
        side = 1 - side;
        if (pct_hit(30)) void'(get_agent(p).write(6'($urandom_range(7)), addr, len));
        else void'(get_agent(p).read(6'($urandom_range(7)), addr, len));
      end
      vt_cycles(2);
    end
  endtask

  // The k-th due that the model counts after cycle t, or -1
  function automatic longint vt_rw_due_after(longint t, int k);
    int seen = 0;
    foreach (vt_rw_due_t[i])
      if (vt_rw_due_t[i] > t) begin
        if (seen == k) return vt_rw_due_t[i];
        seen++;
      end
    return -1;
  endfunction

  // Close-out Cpb of a pair (section 12.8)
  function automatic int vt_rw_closeout(mdc_timing_set s, bit refpb_faw);
    int cpb = vt_dr_wait(s) + 3 * int'(s.tppd) + vt_dr_precharge(s);
    if (refpb_faw) cpb += vt_rw_max(int'(s.tfaw), int'(s.trrd));
    return cpb;
  endfunction

  task automatic vt_rw_debt_round(int r, int wait_after, int slack, int l, inout int fixed_len, output int lead,
                                  inout int reached);
    int     postpone = int'(vt_cfg.ref0[3:0]);
    int     pullin = int'(vt_cfg.ref0[7:4]);
    int     closeout = vt_rw_closeout(vt_ts[vt_fw_active], vt_cfg.ctrl[CTRL_REFPB_FAW]);
    int     n = vt_fw_count;
    int     delay = 20;
    int     room;
    longint alone;
    longint prea = -1;
    longint win_end;
    longint due_first;
    longint due_third;
    bit     alone_seen;
    bit     opened;
    bit     hit;
    string  notes;

    // Busy pair left alone in its round
    alone = vt_rw_alone_t;
    for (int i = 0; i < 12 * l && vt_rw_alone_t == alone; i++) @(posedge clk);
    alone_seen = (vt_rw_alone_t != alone);
    vt_cycles(wait_after);

    // Switch, with the window length set at its PREA
    fork
      vt_fw_switch(1 - vt_fw_active);
      begin
        while (!(vt_fw_count == n + 1 && vt_fw_prea_t[0] >= 0)) @(posedge clk);
        prea                 = vt_fw_prea_t[0];
        vt_rw_first_t        = -1;
        vt_rw_ref_after_t    = -1;
        vt_rw_ref_after_pair = -1;
        while (vt_fw_freq[n] < 0) @(posedge clk);
        if (fixed_len >= 0) delay = vt_rw_max(int'(prea + 2 * longint'(l - slack) - vt_fw_freq[n]) - fixed_len, 1);
        u_clkm.switch_delay = delay;
        while (vt_fw_swap[n] < 0) @(posedge clk);
        vt_rw_after_from = vt_fw_tfc_end;
      end
    join
    win_end = vt_fw_tfc_end;
    if (fixed_len < 0) fixed_len = int'(win_end - vt_fw_freq[n]) - delay;

    // Third due after the PREA, and the first REFPB after the window
    for (int i = 0; i < 4 * l && (vt_rw_due_after(prea, 2) < 0 || vt_rw_ref_after_t < 0); i++) @(posedge clk);
    due_first = vt_rw_due_after(prea, 0);
    due_third = vt_rw_due_after(prea, 2);
    while (due_third >= 0 && vt_cycle <= due_third + 4) @(posedge clk);
    vt_rw_debt_watch = 1'b0;
    vt_rw_after_from = -1;

    // Checks and reach
    lead   = (due_first < 0) ? 0 : int'(due_first - prea);
    room   = (due_third < 0) ? -1 : int'(due_third - win_end);
    opened = vt_rw_first_t == win_end && vt_rw_first_op == MDC_OP_ACT &&
             int'(vt_rw_first_bank[2:0]) == vt_rw_busy_pair;
    hit    = vt_rw_prea_debt + VT_RW_DEBT_WIN <= postpone && win_end - prea <= 2 * longint'(l) && room > 0 &&
             room < closeout && opened;
    if (hit) reached++;
    notes = opened ? "ACT to the busy pair at the end" : "busy pair not opened at the end";
    if (!alone_seen) notes = {notes, ", busy pair not seen alone"};
    if (hit) notes = {notes, ", case reached"};
    $display("RESULT %s round %0d: switch %0d cycles after the busy pair was left alone, PREA at %0d with debt %0d, due %0d later, window %0d cycles (2L %0d), ends %0d before the third due (Cpb %0d), first REFPB %0d after the end (pair %0d), debt at most %0d, %s",
             vt_name, r, wait_after, prea, vt_rw_prea_debt, lead, win_end - prea, 2 * l, room, closeout,
             (vt_rw_ref_after_t < 0) ? -1 : vt_rw_ref_after_t - win_end, vt_rw_ref_after_pair, vt_rw_debt_max, notes);
    if (due_third < 0) vt_fail($sformatf("round %0d: fewer than three dues within %0d cycles of the PREA", r, 4 * l));
    if (vt_rw_prea_debt + VT_RW_DEBT_WIN + 1 > postpone && vt_rw_prea_debt > -pullin)
      vt_fail($sformatf("round %0d: PREA at cycle %0d with debt %0d, so the headroom for SWITCH_WIN %0d plus one refresh was not restored (section 12.4)",
                        r, prea, vt_rw_prea_debt, VT_RW_DEBT_WIN));
    if (vt_rw_debt_max > postpone)
      vt_fail($sformatf("round %0d: debt %0d after a window of %0d cycles that ended %0d cycles before the third due, POSTPONE %0d (sections 12.2 and 12.4)",
                        r, vt_rw_debt_max, win_end - prea, room, postpone));
  endtask

  task automatic vt_test_rw_switch_debt();
    mdc_timing_set s;
    int            l;
    int            fixed_len;
    int            reached;
    int            lead;
    int            wait_after;
    u_clkm.period_ps[1] = u_clkm.period_ps[0];
    vt_ts[1] = mdc_timing_set::lpddr5_like(u_clkm.period_ps[1], 1);
    for (int sp = 0; sp < 2; sp++) begin
      vt_ts[sp].refipb = 7;
      vt_ts[sp].tras   = VT_RW_DEBT_TRAS;
      vt_ts[sp].trc    = vt_ts[sp].tras + vt_ts[sp].trppb;
    end
    s = vt_ts[0];
    l = int'(s.refipb) * vt_rw_tick(s);
    vt_cfg.ctrl = vt_fw_bit(CTRL_REF_EN) | vt_fw_bit(CTRL_REF_PB);
    vt_cfg.ref0 = {16'd0, 8'd255, 4'd8, 4'd2};
    vt_fw_start(0);
    vt_reg_wr(REG_MAINT_WIN, {8'd0, 8'd1, 8'd1, 8'(VT_RW_DEBT_WIN)});
    vt_rw_reset();
    vt_rw_busy_pair  = $urandom_range(7);
    vt_rw_round      = '0;
    vt_rw_alone_t    = -1;
    vt_rw_due_seen   = vt_dev(0).ref_due;
    vt_rw_debt_watch = 1'b0;
    vt_rw_after_from = -1;
    vt_rw_on         = 1'b1;
    vt_rw_debt_on    = 1'b1;
    u_clkm.random_delays = 1'b0;
    u_clkm.lock_delay    = 0;
    u_clkm.switch_delay  = 20;
    begin
      bit [1:0] unmet;
      vt_rw_unmet(unmet);
      if (unmet != 2'b00) vt_fail($sformatf("STATUS.REF_UNMET %b inside the condition of section 12.8", unmet));
    end

    // Traffic to the busy pair
    foreach (vt_rw_row[i]) vt_rw_row[i] = 16'($urandom_range(4000, 100));
    vt_rw_traffic_on = 1'b1;
    fork
      vt_rw_pair_traffic(0);
      vt_rw_pair_traffic(1);
      vt_rw_pair_traffic(2);
    join_none
    $display("NOTE %s: traffic to banks %0d and %0d of channel 0, L %0d cycles, Cpb %0d cycles", vt_name,
             vt_rw_busy_pair, vt_rw_busy_pair + 8, l, vt_rw_closeout(s, vt_cfg.ctrl[CTRL_REFPB_FAW]));

    // Acceptance point steered towards a lead that steps through the sweep
    fixed_len  = -1;
    reached    = 0;
    wait_after = l - 40;
    for (int r = 0; r < VT_RW_DEBT_ROUNDS; r++) begin
      int slack = VT_RW_SLACK_STEP * ((r / VT_RW_LEAD_COUNT) % 3);
      int target = VT_RW_LEAD_FIRST + VT_RW_LEAD_STEP * ((r + 1) % VT_RW_LEAD_COUNT);
      int step;
      vt_rw_debt_round(r, wait_after, slack, l, fixed_len, lead, reached);
      step = lead - target;
      if (step > l / 2) step -= l;
      if (step <= -l / 2) step += l;
      wait_after = wait_after + step;
      if (wait_after < 0) wait_after += l;
      if (wait_after >= 2 * l) wait_after -= l;
    end
    vt_rw_traffic_on = 1'b0;
    vt_wait_idle(400000, "traffic after the switches");
    $display("RESULT %s: %0d of %0d rounds reached a PREA with the headroom for SWITCH_WIN paid, a window within SWITCH_WIN intervals that ends less than Cpb before the third due, and an ACT to the busy pair as the first command after it",
             vt_name, reached, VT_RW_DEBT_ROUNDS);
    if (reached < VT_RW_DEBT_REACH)
      vt_fail($sformatf("only %0d rounds reached the case, at least %0d needed", reached, VT_RW_DEBT_REACH));
    vt_fw_summary(VT_RW_DEBT_ROUNDS);
    vt_finish();
  endtask

  // ==========================================================================
  // All-bank refresh against a ZQ calibration that is always due
  // ==========================================================================
  // CAL0.PERIOD 3 ticks (90 cycles) and LIMIT 1 against a tZQCAL of 150
  // cycles keep a calibration due at all times. Refresh comes first at its
  // deadline (sections 8.2 and 11.2), so every bank is refreshed within
  // POSTPONE+1 intervals (section 12.6), or STATUS.REF_UNMET reports the
  // programming. REFIAB 20 ticks and POSTPONE 2 keep the run short.
  task automatic vt_test_rw_ref_vs_zq();
    int       l;
    int       intervals = 24;
    longint   start;
    bit [1:0] unmet;
    vt_ts[0].tzqcal = 150;
    vt_ts[0].refiab = 20;
    l = int'(vt_ts[0].refiab) * vt_rw_tick(vt_ts[0]);
    vt_cfg.ctrl = vt_fw_bit(CTRL_REF_EN);
    vt_cfg.ref0 = {16'd0, 8'd32, 4'd8, 4'd2};
    vt_fw_start(vt_fw_bit(CTRL_ZQ_EN), {16'd1, 16'd3});
    vt_rw_reset();
    vt_rw_on = 1'b1;
    start = vt_cycle;
    vt_rw_unmet(unmet);
    for (int p = 0; p < MDC_NUM_PORTS; p++) vt_knobs(p, 10, 90, 90);
    vt_fw_depth = 8;
    vt_fw_traffic_start();
    vt_cycles(intervals * l);
    vt_fw_traffic_stop();
    vt_wait_idle(200000, "traffic");
    for (int p = 0; p < MDC_NUM_PORTS; p++) vt_knobs(p, 0, 100, 100);
    for (int p = 0; p < MDC_NUM_PORTS; p++) vt_read_back(p, vt_fw_base + 32'(p) * 32'h0010_0000, 4096);
    vt_wait_idle(100000, "read back");
    begin
      int least = int'((vt_cycle - start) / longint'(l)) - 3;
      for (int ch = 0; ch < 2; ch++) begin
        $display("RESULT %s channel %0d: %0d REFAB and %0d ZQS in %0d cycles, interval %0d cycles, REF_UNMET %0d",
                 vt_name, ch, vt_rw_refab_n[ch], vt_rw_zqs_n[ch], vt_cycle - start, l, unmet[ch]);
        if (vt_rw_zqs_n[ch] < intervals)
          vt_fail($sformatf("channel %0d: only %0d ZQS, so the calibration was not kept due", ch, vt_rw_zqs_n[ch]));
        if (!unmet[ch] && vt_rw_refab_n[ch] < least)
          vt_fail($sformatf("channel %0d: %0d REFAB, at least %0d needed at POSTPONE 2 (section 12.6)", ch,
                            vt_rw_refab_n[ch], least));
        if (unmet[ch] && vt_rw_refab_n[ch] == 0) vt_fail($sformatf("channel %0d: no REFAB at all", ch));
      end
    end
    vt_finish();
  endtask

  // ==========================================================================
  // Periodic retraining yielding to a switch in per-bank mode
  // ==========================================================================
  // CAL1.PERIOD 20 ticks with TRAIN_EN. The retraining count restarts in the
  // cycle before phy_train_start rises (section 16), and each switch ends
  // with a retraining, so the next retraining falls due between PERIOD-1 and
  // PERIOD ticks (and two cycles) after it. Under traffic the retraining is
  // placed right after a refresh. Each round waits for the first REFPB of
  // channel 0 after the latest due, and writes FSP_SWITCH a swept number of
  // cycles after it, so the retraining asks for its headroom (TRAIN_WIN 1 at
  // POSTPONE 2) as the switch is accepted and yields to it. Every refresh PRE
  // after the acceptance must lead to its REFPB before the switch PREA, and
  // the block's own checkers must stay quiet.
  localparam int VT_RW_YIELD_ROUNDS = 24;
  localparam int VT_RW_YIELD_PERIOD = 20;

  task automatic vt_test_rw_force_yield();
    int offered = 0;
    int steps = 0;
    vt_cfg.ctrl = vt_fw_bit(CTRL_REF_EN) | vt_fw_bit(CTRL_REF_PB);
    vt_cfg.ref0 = {16'd0, 8'd255, 4'd8, 4'd2};
    vt_fw_start(vt_fw_bit(CTRL_TRAIN_EN), VT_FW_CAL0, {16'd2000, 16'(VT_RW_YIELD_PERIOD)});
    vt_reg_wr(REG_MAINT_WIN, {8'd0, 8'd1, 8'd1, 8'd1});
    vt_rw_reset();
    vt_rw_on = 1'b1;
    vt_fw_depth = 16;
    vt_fw_wr_pct = 30;
    vt_fw_traffic_start();
    vt_cycles(2000);
    vt_fw_switch(1);

    for (int r = 0; r < VT_RW_YIELD_ROUNDS; r++) begin
      int     tick;
      longint trained;
      longint earliest;
      longint latest;
      longint seen;
      int     wait_after;
      bit     clean;
      tick       = vt_rw_tick(vt_ts[vt_fw_active]);
      trained    = vt_rw_train_t[0];
      earliest   = trained + longint'(VT_RW_YIELD_PERIOD - 1) * longint'(tick);
      latest     = trained + longint'(VT_RW_YIELD_PERIOD) * longint'(tick) + 2;
      wait_after = r % 8;
      while (vt_cycle < latest) @(posedge clk);
      clean = vt_rw_refpb_t[0] < earliest;
      seen  = vt_rw_refpb_t[0];
      while (vt_rw_refpb_t[0] == seen) @(posedge clk);
      vt_cycles(wait_after);
      if (vt_rw_train_t[0] != trained) begin
        $display("NOTE %s round %0d: channel 0 retrained at cycle %0d before the switch", vt_name, r, vt_rw_train_t[0]);
        clean = 1'b0;
      end
      if (clean) offered++;
      $display("NOTE %s round %0d: FSP_SWITCH written %0d cycles after the REFPB at cycle %0d, retraining due from %0d to %0d%s",
               vt_name, r, wait_after, vt_rw_refpb_t[0], earliest, latest,
               clean ? ", first REFPB after the due" : "");
      vt_rw_watch_from = vt_cycle + 5;
      vt_rw_watch      = '{1'b1, 1'b1};
      vt_rw_open       = '{-1, -1};
      vt_fw_switch(1 - vt_fw_active);
      steps += vt_rw_steps[0] + vt_rw_steps[1];
      vt_rw_steps = '{0, 0};
    end
    vt_fw_traffic_stop();
    vt_wait_idle(400000, "traffic after the switches");
    for (int p = 0; p < MDC_NUM_PORTS; p++) vt_knobs(p, 0, 100, 100);
    for (int p = 0; p < MDC_NUM_PORTS; p++) vt_read_back(p, vt_fw_base + 32'(p) * 32'h0010_0000, 8192);
    vt_wait_idle(100000, "read back");
    $display("RESULT %s: %0d of %0d switches written right after the first REFPB past a retraining due, %0d refresh PRE commands between acceptance and PREA, %0d without their REFPB",
             vt_name, offered, VT_RW_YIELD_ROUNDS, steps, vt_rw_lost);
    if (offered < VT_RW_YIELD_ROUNDS / 2)
      vt_fail($sformatf("only %0d switches met a retraining due", offered));
    vt_fw_summary(VT_RW_YIELD_ROUNDS + 1);
    vt_finish();
  endtask

  // ==========================================================================
  // Test list
  // ==========================================================================
  `VT_TEST("pb_switch_window", 200000, vt_test_rw_switch_window())
  `VT_TEST("pb_update_window", 200000, vt_test_rw_update_window())
  `VT_TEST("pb_switch_debt",   400000, vt_test_rw_switch_debt())
  `VT_TEST("ab_ref_vs_zq",     200000, vt_test_rw_ref_vs_zq())
  `VT_TEST("pb_force_yield",   600000, vt_test_rw_force_yield())
