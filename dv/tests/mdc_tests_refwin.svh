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
    int cpb = vt_rw_max(vt_rw_max(vt_rw_max(int'(s.tras), int'(s.trtp)), int'(s.twtp)) + int'(s.trppb),
                        vt_rw_max(int'(s.trdaact), int'(s.twraact)));
    int t = vt_rw_max(int'(s.tpbr2pbr), cpb) + 8;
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
  // keeps channel 0 near its postponement limit, so the headroom of the
  // switch takes the debt to POSTPONE - SWITCH_WIN and the PREA follows its
  // last REFPB. When the PREA comes e cycles before a due and the window
  // ends shortly before the due two intervals later, the window holds two
  // dues and lasts less than 2L, and the third due must not find the debt at
  // POSTPONE before the REFPB after the window goes out.
  //
  // Set point 1 runs the clock and timing of set point 0, so that the window
  // from the PREA to the end of tFC after the swap (step 11 of section 13.1)
  // depends only on the clock manager's delay. At the PREA the test sets that
  // delay so that the window ends e+4 to e+16 cycles before the third due,
  // which keeps it at most 2L - 4 cycles long. The first pass writes
  // FSP_SWITCH at phases 10 cycles apart after a due of channel 0. The second
  // pass repeats the phase whose PREA came closest before a due, moved later
  // so that e sweeps 1 to 12 cycles. A due is taken one tick before the
  // device model counts it (section 12.6 tolerance). The debt is checked by
  // the device model and by the block's own assertion, which stop the run.
  localparam int VT_RW_COARSE_STEP = 10;
  localparam int VT_RW_FINE_ROUNDS = 12;

  longint vt_rw_rise;
  longint vt_rw_due_seen;

  always @(posedge clk) begin
    if (vt_rw_on && rst_n && vt_dev(0).ref_due != vt_rw_due_seen) begin
      vt_rw_due_seen = vt_dev(0).ref_due;
      vt_rw_rise     = vt_cycle;
    end
  end

  task automatic vt_rw_debt_round(int r, int phase, int l, int tick, int shorten, inout int fixed_len,
                                  output int epsilon, inout int reached);
    int     n;
    int     debt_prea;
    int     delay;
    longint rise;
    longint prea;
    longint due_next;
    longint due3;
    longint win_end;
    longint first_ref;
    bit     hit;
    n     = vt_fw_count;
    delay = 20;
    prea  = -1;
    due_next = -1;
    debt_prea = 0;
    rise = vt_rw_rise;
    while (vt_rw_rise == rise) @(posedge clk);
    vt_cycles(phase);
    fork
      vt_fw_switch(1 - vt_fw_active);
      begin
        while (!(vt_fw_count == n + 1 && vt_fw_prea_t[0] >= 0)) @(posedge clk);
        prea      = vt_fw_prea_t[0];
        debt_prea = vt_hr_debt(0);
        due_next  = vt_cycle + (vt_dev(0).next_due_t - longint'($time)) / longint'(u_clkm.period_ps[0]) -
                    longint'(tick);
        while (due_next < prea) due_next += longint'(l);
        if (fixed_len >= 0) begin
          longint target = prea + 2 * longint'(l) - 4 - longint'(shorten);
          delay = int'(target - prea) - fixed_len;
          if (delay < 1) delay = 1;
        end
        u_clkm.switch_delay = delay;
      end
    join
    win_end = vt_fw_tfc_end;
    if (fixed_len < 0) fixed_len = int'(win_end - prea) - delay;
    first_ref = -1;
    for (int i = 0; i < 4 * l && first_ref < 0; i++) begin
      if (vt_rw_refpb_t[0] >= win_end) first_ref = vt_rw_refpb_t[0];
      else @(posedge clk);
    end
    due3    = due_next + 2 * longint'(l);
    epsilon = int'(due_next - prea);
    hit     = debt_prea <= 0 && win_end - prea <= 2 * longint'(l) && win_end < due3 && first_ref >= due3;
    if (hit) reached++;
    $display("RESULT %s round %0d: phase %0d, PREA at %0d with debt %0d, due %0d later, window %0d cycles (2L %0d), ends %0d before the third due, first REFPB %0d after the end%s",
             vt_name, r, phase, prea, debt_prea, epsilon, win_end - prea, 2 * l, due3 - win_end,
             (first_ref < 0) ? -1 : first_ref - win_end, hit ? ", case reached" : "");
  endtask

  task automatic vt_test_rw_switch_debt();
    mdc_timing_set s;
    int            l;
    int            tick;
    int            fixed_len;
    int            reached;
    int            rounds;
    int            best_phase;
    int            best_epsilon;
    int            epsilon;
    u_clkm.period_ps[1] = u_clkm.period_ps[0];
    vt_ts[1] = mdc_timing_set::lpddr5_like(u_clkm.period_ps[1], 1);
    vt_ts[0].refipb = 7;
    vt_ts[1].refipb = 7;
    s    = vt_ts[0];
    tick = vt_rw_tick(s);
    l    = int'(s.refipb) * tick;
    vt_cfg.ctrl = vt_fw_bit(CTRL_REF_EN) | vt_fw_bit(CTRL_REF_PB);
    vt_cfg.ref0 = {16'd0, 8'd255, 4'd8, 4'd2};
    vt_fw_start(0);
    vt_reg_wr(REG_MAINT_WIN, {8'd0, 8'd1, 8'd1, 8'd2});
    vt_rw_reset();
    vt_rw_due_seen = vt_dev(0).ref_due;
    vt_rw_rise     = -1;
    vt_rw_on       = 1'b1;
    u_clkm.random_delays = 1'b0;
    u_clkm.lock_delay    = 0;
    u_clkm.switch_delay  = 20;
    begin
      bit [1:0] unmet;
      vt_rw_unmet(unmet);
      if (unmet != 2'b00) vt_fail($sformatf("STATUS.REF_UNMET %b inside the condition of section 12.8", unmet));
    end

    vt_hr_busy = 0;
    vt_hr_bank = 0;
    foreach (vt_hr_row[b]) vt_hr_row[b] = 16'($urandom_range(4000, 100));
    vt_hr_traffic_on = 1'b1;
    fork
      vt_hr_traffic(0);
      vt_hr_traffic(1);
      vt_hr_traffic(2);
    join_none
    vt_cycles(6 * l);

    fixed_len    = -1;
    reached      = 0;
    rounds       = 0;
    best_phase   = 0;
    best_epsilon = l;
    for (int phase = 0; phase < l; phase += VT_RW_COARSE_STEP) begin
      vt_rw_debt_round(rounds, phase, l, tick, 0, fixed_len, epsilon, reached);
      if (epsilon < best_epsilon) begin
        best_epsilon = epsilon;
        best_phase   = phase;
      end
      rounds++;
      vt_cycles(l);
    end
    $display("NOTE %s: closest PREA %0d cycles before a due at phase %0d", vt_name, best_epsilon, best_phase);
    for (int k = 0; k < VT_RW_FINE_ROUNDS; k++) begin
      int target = 1 + k;
      int phase = (best_phase + best_epsilon - target + l) % l;
      vt_rw_debt_round(rounds, phase, l, tick, 6 * (k % 3), fixed_len, epsilon, reached);
      rounds++;
      vt_cycles(l);
    end
    vt_hr_traffic_on = 1'b0;
    vt_wait_idle(400000, "traffic after the switches");
    $display("RESULT %s: %0d of %0d rounds reached a PREA with the debt at 0 and a window within SWITCH_WIN that ends before the third due, with the next REFPB at or after that due",
             vt_name, reached, rounds);
    if (reached == 0) vt_fail("the sweep never reached a window ending just before a due with the REFPB after it");
    vt_fw_summary(rounds);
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
