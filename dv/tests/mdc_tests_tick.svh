// ============================================================================
// mdc_tests_tick.svh : refresh tick against real time across switches
// ============================================================================

  // ==========================================================================
  // Refresh engine start and tick phase at the ports
  // ==========================================================================
  // The device models place refresh dues from the tick phase of the last
  // initialization and from the first cycle with CTRL.REF_EN and
  // STATUS.INIT_DONE both 1 (Interface Specification, sections 12.1 and 14).
  // Both are taken here for every test, from the writes to CTRL, clkm_ack of
  // the clock-manager handshake of a full initialization and its last ZQL.
  bit       vt_tk_ref_en;
  bit       vt_tk_ref_pb;
  bit       vt_tk_init_done;
  bit       vt_tk_init_full;
  bit       vt_tk_anchored;
  bit [1:0] vt_tk_zql;
  bit       vt_tk_ack_q;
  bit       vt_tk_rst_q;

  function automatic void vt_tk_start(int lo, int hi);
    for (int ch = 0; ch < 2; ch++) vt_dev(ch).engine_started(lo, hi, vt_tk_ref_pb);
  endfunction

  function automatic void vt_tk_sample();
    bit        running = vt_tk_ref_en && vt_tk_init_done;
    bit [31:0] value = apb_pwdata;

    // Block reset
    if (!rst_n) begin
      if (vt_tk_rst_q) for (int ch = 0; ch < 2; ch++) vt_dev(ch).block_reset();
      vt_tk_ref_en    = 1'b0;
      vt_tk_init_done = 1'b0;
      vt_tk_init_full = 1'b0;
      return;
    end

    // Write to CTRL, which takes effect at the end of its access phase
    if (apb_psel && apb_penable && apb_pready && apb_pwrite && apb_pprot[0] && apb_pstrb[0] &&
        apb_paddr[11:2] == REG_CTRL[11:2]) begin
      if (value[CTRL_INIT_START] && !vt_tk_init_done && !vt_tk_init_full) begin
        if (value[CTRL_SKIP_INIT]) begin
          // The load is at once, then the reciprocal takes up to 10 cycles.
          for (int ch = 0; ch < 2; ch++) vt_dev(ch).tick_anchor(0, 12);
          vt_tk_init_done = 1'b1;
        end else begin
          vt_tk_init_full = 1'b1;
          vt_tk_anchored  = 1'b0;
          vt_tk_zql       = '0;
        end
      end
      vt_tk_ref_en = value[CTRL_REF_EN];
      vt_tk_ref_pb = value[CTRL_REF_PB];
      if (vt_tk_ref_en && vt_tk_init_done && !running) vt_tk_start(0, 2);
      if (!(vt_tk_ref_en && vt_tk_init_done) && running)
        for (int ch = 0; ch < 2; ch++) vt_dev(ch).engine_stopped();
    end

    // Full initialization. From the first cycle with clkm_ack registered
    // high the tick adds the boot set's increment, and the load after the
    // handshake stops it for up to 10 cycles. INIT_DONE follows tZQLAT after
    // the later channel's ZQL.
    if (vt_tk_init_full) begin
      if (clkm_ack && !vt_tk_ack_q && !vt_tk_anchored) begin
        for (int ch = 0; ch < 2; ch++) vt_dev(ch).tick_anchor(-1, 11);
        vt_tk_anchored = 1'b1;
      end
      for (int ch = 0; ch < 2; ch++)
        if (vt_tk_anchored && phy_cmd_valid[ch] && phy_cmd_op[5*ch+:5] == MDC_OP_ZQL) vt_tk_zql[ch] = 1'b1;
      if (vt_tk_zql == 2'b11) begin
        mdc_dev_model device = vt_dev(0);
        int           zqlat = int'(device.tset[device.active_sp].tzqlat);
        vt_tk_init_full = 1'b0;
        vt_tk_init_done = 1'b1;
        if (vt_tk_ref_en) vt_tk_start(zqlat - 1, zqlat + 3);
      end
    end
  endfunction

  always @(posedge clk) begin
    vt_tk_sample();
    vt_tk_ack_q = clkm_ack;
    vt_tk_rst_q = rst_n;
  end

  // ==========================================================================
  // Switches with refresh at its limits, dues in real time
  // ==========================================================================
  // Many switches between set points 0 and 3 and through 1 and 2, each to a
  // new set point, with the debt held at POSTPONE by deep traffic before most
  // switches and pulled in to -PULLIN on idle before the others. MR4 polling runs with a new code
  // before every switch, so dues keep meeting code changes. The device
  // models check every due, the postponement and pull-in limits and the
  // bank deadlines in real time, from the clock that the clock-manager
  // model drives.
  localparam bit [31:0] VT_TK_RATE = 32'h4444_8888;
  localparam int        VT_TK_MR4_PERIOD = 16;
  localparam int        VT_TK_IDLE = 16;

  int vt_tk_waits     [2];
  int vt_tk_postponed [2];
  int vt_tk_idles     [2];
  int vt_tk_pulled    [2];

  // Longest switch window in ps without retraining: tRPab, the MRW list and
  // both handshakes at the old clock, tFC at the new one, and the overhead
  // budget of section 13.3 at the slower of the two
  function automatic longint vt_tk_switch_ps();
    longint worst = 0;
    for (int from = 0; from < MDC_NUM_FSP; from++)
      for (int to = 0; to < MDC_NUM_FSP; to++)
        if (from != to) begin
          mdc_timing_set a = vt_ts[from];
          mdc_timing_set b = vt_ts[to];
          longint old_ps = longint'(u_clkm.period_ps[from]);
          longint new_ps = longint'(u_clkm.period_ps[to]);
          longint mrw = longint'(vt_soak_max(vt_soak_max(a.tmrw, a.tmrd), a.ca_mr)) + 2;
          longint old_cycles = longint'(a.trpab) + 2 + longint'(a.mr_count + 2) * mrw +
                               longint'(g_phy[0].u_phy.freq_ack_delay) + longint'(u_clkm.max_delay) + 12;
          longint new_cycles = longint'(vt_soak_max(b.tfc, 6)) + 8;
          longint total = old_cycles * old_ps + new_cycles * new_ps + 64 * vt_soak_max(old_ps, new_ps);
          worst = vt_soak_max(worst, total);
        end
    return worst;
  endfunction

  // Refresh registers of one half. SWITCH_WIN covers the longest switch at
  // the shortest interval, which is REFI ticks because every REF_RATE entry
  // is at least 4.
  task automatic vt_tk_program(bit pb, int postpone, int pullin);
    mdc_timing_set s = vt_ts[0];
    longint        interval = longint'(pb ? s.refipb : s.refiab) * longint'(s.tick) * longint'(u_clkm.period_ps[0]);
    int            window = int'(vt_tk_switch_ps() / interval) + 1;
    bit [31:0]     status;
    vt_cfg.ref0 = {16'd0, 8'(VT_TK_IDLE), 4'(pullin), 4'(postpone)};
    vt_reg_wr(REG_REF0, vt_cfg.ref0);
    vt_reg_wr(REG_REF_RATE, VT_TK_RATE);
    vt_reg_wr(REG_REF1, (32'd1 << 19) | (32'd7 << 16) | 32'(VT_TK_MR4_PERIOD));
    vt_reg_wr(REG_MAINT_WIN, {8'd0, 8'd1, 8'd1, 8'(window)});
    $display("NOTE %s: %s refresh, POSTPONE %0d, PULLIN %0d, shortest interval %0d ps, longest switch %0d ps, SWITCH_WIN %0d",
             vt_name, pb ? "per-bank" : "all-bank", postpone, pullin, interval, vt_tk_switch_ps(), window);
    if (window + 1 > postpone + pullin || (!pb && window + 1 > postpone) || (pb && window + 10 > 8 * (postpone + 1)))
      vt_fail($sformatf("SWITCH_WIN %0d outside the window rows at POSTPONE %0d and PULLIN %0d (section 12.8)", window,
                        postpone, pullin));
    for (int ch = 0; ch < 2; ch++) begin
      vt_dev(ch).mr4_en   = 1'b1;
      vt_dev(ch).ref_rate = VT_TK_RATE;
      vt_dev(ch).start_refresh_check($time, pb, postpone, pullin);
    end
    vt_fw_ctrl = (vt_fw_ctrl & ~vt_fw_bit(CTRL_REF_PB)) | vt_fw_bit(CTRL_REF_EN) | (32'(pb) << CTRL_REF_PB);
    vt_cfg.ctrl = vt_fw_ctrl & ~vt_fw_bit(CTRL_SKIP_INIT);
    vt_reg_wr(REG_CTRL, vt_fw_ctrl);
    vt_cycles(40);
    vt_reg_rd(REG_STATUS, status);
    if (status[STATUS_REF_UNMET_LSB+:2] != 2'b00)
      vt_fail($sformatf("STATUS.REF_UNMET %b with the test's refresh programming", status[STATUS_REF_UNMET_LSB+:2]));
  endtask

  // Per-bank traffic keeps one open row in every bank of both channels, each
  // port on its own columns of that row. Every pair then has queued work on
  // an open bank, so an owed REFPB waits for its deadline (sections 12.2 and
  // 12.3) instead of going out on an idle or closed pair.
  localparam bit [15:0] VT_TK_ROW = 16'h0031;

  task automatic vt_tk_bank_traffic(int p);
    mdc_addr_map map = get_ref().map;
    int          len = 32 / PORT_BYTES[p] - 1;
    while (vt_fw_traffic_on) begin
      if (get_agent(p).outstanding() < vt_fw_depth) begin
        int        ch = int'($urandom_range(1));
        bit [3:0]  bank = 4'($urandom_range(15));
        bit [5:0]  col = 6'(16 * p + int'($urandom_range(15)));
        bit [31:0] addr = 32'(map.encode(ch, bank, VT_TK_ROW, col));
        bit [5:0]  id = 6'($urandom_range(7));
        if (pct_hit(vt_fw_wr_pct)) void'(get_agent(p).write(id, addr, len));
        else void'(get_agent(p).read(id, addr, len));
      end
      vt_cycles(3);
    end
  endtask

  task automatic vt_tk_traffic_start(bit pb);
    if (!pb) begin
      vt_fw_traffic_start();
      return;
    end
    if (vt_fw_traffic_on) return;
    vt_fw_traffic_on = 1'b1;
    fork
      vt_tk_bank_traffic(0);
      vt_tk_bank_traffic(1);
      vt_tk_bank_traffic(2);
      vt_tk_bank_traffic(3);
    join_none
  endtask

  // Clock-manager wait of a switch under traffic, 31 to 40 cycles to
  // clkm_ack. The clock must take its new period only from the acknowledge
  // (section 4.6). The wait is split so that a clock manager which changed
  // the period lock_delay cycles before its acknowledge would do so early on
  // every switch to a slower clock and late on every switch to a faster one.
  // The tick would then fall further behind time with each round trip, and
  // the debt at POSTPONE would show it.
  function automatic void vt_tk_clkm_wait(int target);
    bit slower = u_clkm.period_ps[target] > u_clkm.period_ps[vt_fw_active];
    int short_wait = int'($urandom_range(4, 1));
    int long_wait = int'($urandom_range(u_clkm.max_delay - 4, u_clkm.max_delay - 10));
    u_clkm.random_delays = 1'b0;
    u_clkm.switch_delay  = slower ? short_wait : long_wait;
    u_clkm.lock_delay    = slower ? long_wait : short_wait;
  endfunction

  // Debt as the device model counts it, the fewest dues of its hypotheses
  function automatic int vt_tk_debt(int ch);
    return int'(vt_dev(ch).ref_due - vt_dev(ch).ref_issued);
  endfunction

  task automatic vt_tk_half(bit pb, int postpone, int pullin, int targets[]);
    vt_tk_program(pb, postpone, pullin);
    foreach (targets[k]) begin
      int ch = k % 2;
      bit reached = 1'b0;
      int half = pb ? 1 : 0;
      for (int c = 0; c < 2; c++) vt_dev(c).set_temperature(3'($urandom_range(7)));
      if (targets[k] == vt_fw_active)
        vt_fail($sformatf("switch %0d of the %s half keeps set point %0d", k, pb ? "per-bank" : "all-bank",
                          targets[k]));

      // Every fourth switch starts from an idle channel pulled in to the limit.
      if (k % 4 == 3) begin
        u_clkm.random_delays = 1'b1;
        vt_fw_traffic_stop();
        vt_wait_idle(200000, "traffic before an idle switch");
        vt_tk_idles[half]++;
        for (int n = 0; n < 40 * vt_fw_debt_limit(postpone) && !reached; n += 4) begin
          vt_cycles(4);
          reached = vt_tk_debt(0) <= -pullin && vt_tk_debt(1) <= -pullin;
        end
        if (reached) vt_tk_pulled[half]++;
        $display("NOTE switch to %0d from idle at cycle %0d, debts %0d and %0d, pull-in limit %0s", targets[k],
                 vt_cycle, vt_tk_debt(0), vt_tk_debt(1), reached ? "reached" : "not reached");
      end else begin
        vt_tk_clkm_wait(targets[k]);
        vt_tk_traffic_start(pb);
        vt_tk_waits[half]++;
        vt_fw_wait_debt(ch, 4 * vt_fw_debt_limit(postpone), reached, 1, 1'b1);
        if (reached) vt_tk_postponed[half]++;
        $display("NOTE switch to %0d under traffic at cycle %0d, channel %0d debt %0d, postponement limit %0s",
                 targets[k], vt_cycle, ch, vt_tk_debt(ch), reached ? "reached" : "not reached");
      end
      vt_fw_switch(targets[k]);
      vt_cycles(int'($urandom_range(400, 50)));
    end
    vt_fw_traffic_stop();
    vt_wait_idle(400000, "traffic after the switches");
  endtask

  task automatic vt_test_fsp_tick_realtime();
    int      targets[] = '{3, 0, 3, 1, 2, 3, 0, 2, 1, 0, 3, 0, 1, 3, 2, 0, 3, 2, 1, 3, 0, 3};
    int      targets_pb[] = '{0, 3, 0, 1, 2, 3, 0, 2, 1, 0, 3, 0, 1, 3, 2, 0, 3, 2, 1, 3, 0, 3};
    longint  dues = 0;
    longint  pullins = 0;
    int      hypotheses = 0;
    int      refipb = 8;
    bit      outside = 1'b1;

    // The shortest REFIPB from 8 up that keeps every set point inside the
    // per-bank rows of section 12.8 (9, for set point 3)
    while (outside) begin
      outside = 1'b0;
      for (int sp = 0; sp < MDC_NUM_FSP; sp++) begin
        vt_ts[sp].refiab = 24;
        vt_ts[sp].refipb = refipb;
        if (!vt_dr_pb_inside(vt_ts[sp], 1'b0)) outside = 1'b1;
      end
      if (outside) refipb++;
    end
    vt_cfg.ctrl = '0;
    vt_fw_depth = 24;
    vt_fw_start(0);

    // All-bank half, then per-bank after the engine is stopped
    vt_tk_half(1'b0, 3, 3, targets);
    for (int ch = 0; ch < 2; ch++) vt_dev(ch).stop_refresh_check("refresh mode change");
    vt_fw_ctrl = vt_fw_ctrl & ~vt_fw_bit(CTRL_REF_EN);
    vt_reg_wr(REG_CTRL, vt_fw_ctrl);
    vt_cycles(100);
    vt_tk_half(1'b1, 4, 4, targets_pb);

    // Read back what the traffic wrote
    for (int p = 0; p < MDC_NUM_PORTS; p++) vt_read_back(p, vt_fw_base + 32'(p) * 32'h0010_0000, 4096);
    vt_wait_idle(100000, "read back");

    for (int ch = 0; ch < 2; ch++) begin
      dues += vt_dev(ch).dues_checked;
      pullins += vt_dev(ch).pullins_checked;
      if (vt_dev(ch).hypotheses_max > hypotheses) hypotheses = vt_dev(ch).hypotheses_max;
    end
    for (int half = 0; half < 2; half++)
      $display("RESULT %s %s half: %0d of %0d switches under traffic at POSTPONE, %0d of %0d idle switches at -PULLIN",
               vt_name, half ? "per-bank" : "all-bank", vt_tk_postponed[half], vt_tk_waits[half], vt_tk_pulled[half],
               vt_tk_idles[half]);
    $display("RESULT %s: %0d debt checks, %0d pull-in checks, at most %0d due hypotheses per channel", vt_name, dues,
             pullins, hypotheses);
    for (int a = 0; a < MDC_NUM_FSP; a++)
      for (int b = 0; b < MDC_NUM_FSP; b++)
        if (u_clkm.pairs[a][b] != 0) $display("RESULT %s: %0d clock changes from %0d to %0d", vt_name, u_clkm.pairs[a][b], a, b);

    // The stimulus must have reached the limits it is meant to test.
    for (int half = 0; half < 2; half++) begin
      if (4 * vt_tk_postponed[half] < 3 * vt_tk_waits[half])
        vt_fail($sformatf("half %0d: POSTPONE reached before only %0d of %0d switches under traffic", half,
                          vt_tk_postponed[half], vt_tk_waits[half]));
      if (vt_tk_pulled[half] == 0) vt_fail($sformatf("half %0d: -PULLIN never reached before an idle switch", half));
    end
    if (u_clkm.pairs[0][3] == 0 || u_clkm.pairs[3][0] == 0 || u_clkm.pairs[1][2] == 0 || u_clkm.pairs[2][1] == 0)
      vt_fail("the switches did not cover 0 to 3, 3 to 0, 1 to 2 and 2 to 1");
    if (pullins == 0) vt_fail("no refresh was checked against the pull-in limit");
    vt_fw_summary(2 * targets.size());
    vt_finish();
  endtask

  // ==========================================================================
  // Test list
  // ==========================================================================
  `VT_TEST("fsp_tick_realtime", 1500000, vt_test_fsp_tick_realtime())
