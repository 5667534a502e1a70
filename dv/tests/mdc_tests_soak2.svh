// ============================================================================
// mdc_tests_soak2.svh : wake bound per set point, late refresh PRE
// ============================================================================

  // ==========================================================================
  // Wake latency of an urgent display read at one set point
  // ==========================================================================
  // The bound of section 15.1 is checked at a set point below the top one,
  // after a switch there. For each power state and channel, a calibration
  // read finds the gap from the last read beat to the entry command (SRE,
  // or PDE with PWR1 allowing power-down only). Each round then times the
  // AR handshake h of a one-chunk read on port 2 at nine offsets across the
  // predicted entry, from h+5 down to h-3, so that the entry is held off,
  // races the read or is already made. A round is checked when its entry
  // command went out after the round started and before the read's RD.
  // SR_IDLE is shorter than the all-bank interval at every set point,
  // because a due in power-down restarts the idle time (section 15).
  localparam bit [31:0] VT_SK_PWR0    = {16'd200, 16'd48};
  localparam int        VT_SK_OFFSETS = 9;

  typedef struct {
    int     rounds;
    int     raced;
    int     worst;
    int     worst_exit;
  } vt_sk_tally_t;

  // Tallies of the self-refresh (0) and power-down (1) rounds
  vt_sk_tally_t vt_sk_tally [2];

  function automatic int vt_sk_exit_by(int unsigned enter_min);
    int by = int'(enter_min) + 4;
    return (by < 10) ? 10 : by;
  endfunction

  // Index of the first command after a cycle, or -1
  function automatic int vt_sk_next(int ch, longint after);
    foreach (vt_rv_log[ch][i]) if (vt_rv_log[ch][i].at > after) return i;
    return -1;
  endfunction

  // Last command of a kind in [from, upto), or -1
  function automatic int vt_sk_last(int ch, bit [4:0] op, longint from, longint upto);
    int found = -1;
    foreach (vt_rv_log[ch][i])
      if (vt_rv_log[ch][i].at >= from && vt_rv_log[ch][i].at < upto && vt_rv_log[ch][i].op == op) found = i;
    return found;
  endfunction

  // Charged latency bound of section 15.1, with its floor of 14 cycles
  function automatic int vt_sk_charge_bound(int exit_and_wait);
    return (exit_and_wait > 14) ? exit_and_wait : 14;
  endfunction

  // One urgent read, with the checks of section 15.1
  task automatic vt_sk_wake_round(string what, int k, int ch, int level, longint start, bit self_refresh,
                                  mdc_timing_set s);
    bit [4:0]    entry = self_refresh ? MDC_OP_SRE : MDC_OP_PDE;
    bit [4:0]    leave = self_refresh ? MDC_OP_SRX : MDC_OP_PDX;
    int          exit_by = vt_sk_exit_by(self_refresh ? s.tsr : s.tcke);
    int          bound = vt_sk_charge_bound(exit_by + int'(self_refresh ? s.txsr : s.txp));
    mdc_addr_map map = get_ref().map;
    mdc_axi_txn  r;
    longint      h;
    longint      rd_at = -1;
    int          in;
    int          out;
    int          first;
    r = get_agent(2).read(6'(k % 16), 32'(map.encode(ch, 4'(k % 8), 16'(200 + k), 6'(k % 8))), 1);
    vt_wait_txn(r, 20000);
    vt_cycles(2);
    h = r.t_addr;
    foreach (vt_rv_log[ch][i])
      if (vt_rv_log[ch][i].at > h && vt_rv_log[ch][i].op == MDC_OP_RD) begin
        rd_at = vt_rv_log[ch][i].at;
        break;
      end
    if (rd_at < 0) begin
      vt_fail($sformatf("%s round %0d: no RD on channel %0d after the AR handshake at %0d", what, k, ch, h));
      return;
    end
    in = vt_sk_last(ch, entry, start, rd_at);
    if (in < 0) begin
      $display("RESULT %s round %0d channel %0d urgency %0d: AR at %0d, no %s, read latency %0d", what, k, ch, level, h,
               mdc_dev_model::op_name(entry), r.t_resp - r.t_addr);
      return;
    end
    out = vt_rv_find(ch, leave, vt_rv_log[ch][in].at + 1);
    first = (out < 0) ? -1 : vt_sk_next(ch, vt_rv_log[ch][out].at);
    if (out < 0 || first < 0 || vt_rv_log[ch][out].at > rd_at) begin
      vt_fail($sformatf("%s round %0d channel %0d: %s at %0d and no %s before the read's RD at %0d", what, k, ch,
                        mdc_dev_model::op_name(entry), vt_rv_log[ch][in].at, mdc_dev_model::op_name(leave), rd_at));
      return;
    end
    begin
      longint exit_at = vt_rv_log[ch][out].at;
      longint charged = vt_rv_log[ch][first].at - h;
      int     t = self_refresh ? 0 : 1;
      vt_sk_tally[t].rounds++;
      if (vt_rv_log[ch][in].at >= h) vt_sk_tally[t].raced++;
      if (int'(charged) > vt_sk_tally[t].worst) vt_sk_tally[t].worst = int'(charged);
      if (int'(exit_at - h) > vt_sk_tally[t].worst_exit) vt_sk_tally[t].worst_exit = int'(exit_at - h);
      $display("RESULT %s round %0d channel %0d urgency %0d: AR at %0d, %s at %0d, %s at %0d (bound h+%0d), first command %0d, charged %0d, bound %0d",
               what, k, ch, level, h, mdc_dev_model::op_name(entry), vt_rv_log[ch][in].at,
               mdc_dev_model::op_name(leave), exit_at, exit_by, vt_rv_log[ch][first].at, charged, bound);
      if (exit_at > h + longint'(exit_by))
        vt_fail($sformatf("%s round %0d channel %0d: %s %0d cycles after the AR handshake, at most %0d (section 15.1)",
                          what, k, ch, mdc_dev_model::op_name(leave), exit_at - h, exit_by));
      if (charged > longint'(bound))
        vt_fail($sformatf("%s round %0d channel %0d: wake latency %0d charged to an urgent read, bound %0d (section 15.1)",
                          what, k, ch, charged, bound));
    end
  endtask

  // Calibration and the sweep of one power state on one channel
  task automatic vt_sk_sweep(int ch, bit self_refresh, mdc_timing_set s);
    string       what = "power-down";
    bit [4:0]    entry = self_refresh ? MDC_OP_SRE : MDC_OP_PDE;
    mdc_addr_map map = get_ref().map;
    mdc_axi_txn  w;
    longint      gap;
    longint      call_lag;
    longint      called;
    int          idx;
    if (self_refresh) what = "self-refresh";
    axi2_urgency = 2'd2;
    @(negedge clk);
    called = vt_cycle;
    w = get_agent(0).read(6'(40), 32'(map.encode(ch, 4'(3), 16'(202), 6'(0))), 1);
    vt_wait_txn(w, 20000);
    call_lag = w.t_addr - called;
    vt_rv_wait_op(ch, entry, vt_rv_rd_beat[ch], 20000, idx);
    gap = vt_rv_log[ch][idx].at - vt_rv_rd_beat[ch];
    $display("NOTE %s channel %0d: %s %0d cycles after the last read beat, AR %0d cycles after the call", what, ch,
             mdc_dev_model::op_name(entry), gap, call_lag);
    for (int j = 0; j < VT_SK_OFFSETS; j++) begin
      int     k = 2 * VT_SK_OFFSETS * int'(self_refresh) + VT_SK_OFFSETS * ch + j;
      int     level = 2 + j % 2;
      longint start;
      longint predicted;
      axi2_urgency = 2'(level);
      w = get_agent(0).read(6'(41), 32'(map.encode(ch, 4'(3), 16'(203 + j), 6'(0))), 1);
      vt_wait_txn(w, 20000);
      start     = vt_cycle;
      predicted = vt_rv_rd_beat[ch] + gap;
      while (vt_cycle < predicted - 5 + longint'(j) - call_lag) @(negedge clk);
      vt_sk_wake_round(what, k, ch, level, start, self_refresh, s);
      vt_wait_idle(100000, "urgent read");
    end
  endtask

  task automatic vt_test_sk_wake(int sp);
    mdc_timing_set s;
    int            sr_wake;
    int            pd_wake;
    int            lat_sr;
    int            lat_pd;
    vt_cfg.ctrl = vt_fw_bit(CTRL_REF_EN);
    vt_fw_start(vt_fw_bit(CTRL_PD_EN) | vt_fw_bit(CTRL_SR_EN), VT_FW_CAL_OFF, VT_FW_CAL_OFF);
    vt_phy_offset(0);
    vt_knobs(0, 0, 100, 100);
    vt_knobs(2, 0, 100, 100);
    vt_sk_tally = '{'{0, 0, -1, -1}, '{0, 0, -1, -1}};
    vt_fw_switch(sp);
    s       = vt_fw_commit[sp];
    sr_wake = vt_sk_charge_bound(vt_sk_exit_by(s.tsr) + int'(s.txsr));
    pd_wake = vt_sk_charge_bound(vt_sk_exit_by(s.tcke) + int'(s.txp));
    lat_sr  = (sr_wake + 15) / 16;
    lat_pd  = (pd_wake + 15) / 16;
    $display("NOTE set point %0d: tSR %0d tXSR %0d tCKE %0d tXP %0d, wake latency %0d and %0d, LAT %0d for self-refresh, %0d for power-down only",
             sp, s.tsr, s.txsr, s.tcke, s.txp, sr_wake, pd_wake, lat_sr, lat_pd);
    if (16 * lat_pd >= sr_wake) vt_fail("the set leaves no PWR1 value that allows power-down but not self-refresh");
    vt_reg_wr(REG_PWR0, VT_SK_PWR0);
    vt_rv_start();

    vt_reg_wr(REG_PWR1, {8'(lat_pd), 8'(lat_pd), 8'hFF, 8'hFF});
    for (int ch = 0; ch < 2; ch++) vt_sk_sweep(ch, 1'b0, s);
    vt_reg_wr(REG_PWR1, {8'(lat_sr), 8'(lat_sr), 8'hFF, 8'hFF});
    for (int ch = 0; ch < 2; ch++) vt_sk_sweep(ch, 1'b1, s);
    axi2_urgency = 2'd0;

    $display("RESULT %s: self-refresh %0d rounds checked, %0d with SRE at or after the AR, worst exit h+%0d (bound h+%0d), worst charge %0d (bound %0d)",
             vt_name, vt_sk_tally[0].rounds, vt_sk_tally[0].raced, vt_sk_tally[0].worst_exit, vt_sk_exit_by(s.tsr),
             vt_sk_tally[0].worst, vt_sk_charge_bound(vt_sk_exit_by(s.tsr) + int'(s.txsr)));
    $display("RESULT %s: power-down %0d rounds checked, %0d with PDE at or after the AR, worst exit h+%0d (bound h+%0d), worst charge %0d (bound %0d)",
             vt_name, vt_sk_tally[1].rounds, vt_sk_tally[1].raced, vt_sk_tally[1].worst_exit, vt_sk_exit_by(s.tcke),
             vt_sk_tally[1].worst, vt_sk_charge_bound(vt_sk_exit_by(s.tcke) + int'(s.txp)));
    // Only rounds that passed through the power state check the bound.
    if (vt_sk_tally[0].rounds == 0) vt_fail("no self-refresh round was checked");
    if (vt_sk_tally[1].rounds == 0) vt_fail("no power-down round was checked");
    if (vt_sk_tally[0].raced == 0 && vt_sk_tally[1].raced == 0)
      vt_fail("no entry command went out at or after the AR handshake, so the race of section 15 was not reached");
    vt_fw_summary(1);
    vt_finish();
  endtask

  // ==========================================================================
  // PRE of the next pair after a REFPB in a headroom payment
  // ==========================================================================
  // Per-bank refresh with every bank open and the port side idle. An update
  // window with UPD_WIN 15 makes each engine pay refreshes down to -PULLIN
  // (section 12.4), so a PRE of the next pair follows each REFPB. Such a PRE
  // has its first legal cycle one cycle after the REFPB (CAREF 1), and by
  // the requester case of section 5.4 it goes out exactly two cycles after
  // the REFPB. Every other command of the payment after its first is on its
  // first legal cycle. Only reads are sent, so no traffic is left in the
  // queue when the request rises.
  localparam int VT_SK_PAY_ROUNDS = 6;

  typedef struct {
    int pays;
    int late_pre;
    int checked;
  } vt_sk_pay_t;

  vt_sk_pay_t vt_sk_pay [2];

  function automatic void vt_sk_pay_check(int round, int ch, longint from, longint upto);
    int idx[$];
    foreach (vt_rv_log[ch][i]) if (vt_rv_log[ch][i].at >= from && vt_rv_log[ch][i].at < upto) idx.push_back(i);
    if (idx.size() == 0) begin
      vt_fail($sformatf("round %0d channel %0d: no command before the update window opened", round, ch));
      return;
    end
    vt_sk_pay[ch].pays++;
    foreach (idx[n]) begin
      vt_rv_cmd_t c = vt_rv_log[ch][idx[n]];
      vt_rv_cmd_t p;
      longint     late;
      bit         listed;
      string      note = "";
      if (c.op != MDC_OP_PRE && c.op != MDC_OP_REFPB) begin
        vt_fail($sformatf("round %0d: %s in a headroom payment", round, vt_rv_text(ch, idx[n])));
        continue;
      end
      if (n == 0) continue;
      p      = vt_rv_log[ch][idx[n]-1];
      late   = vt_rv_late(ch, idx[n]);
      listed = c.op == MDC_OP_PRE && p.op == MDC_OP_REFPB && c.first <= p.at + 1;
      vt_sk_pay[ch].checked++;
      if (listed) begin
        vt_sk_pay[ch].late_pre++;
        note = ", requester case of section 5.4";
      end
      $display("RESULT refpb_pre round %0d: %s, %0d after the %s before%s", round, vt_rv_text(ch, idx[n]), c.at - p.at,
               mdc_dev_model::op_name(p.op), note);
      if (listed && c.at != p.at + 2)
        vt_fail($sformatf("round %0d: %s, %0d cycles after its REFPB, exactly 2 allowed (section 5.4)", round,
                          vt_rv_text(ch, idx[n]), c.at - p.at));
      if (!listed && late != 0)
        vt_fail($sformatf("round %0d: %s went out %0d cycles after its first legal cycle", round,
                          vt_rv_text(ch, idx[n]), late));
    end
  endfunction

  task automatic vt_test_sk_refpb_pre();
    vt_sk_pay = '{'{0, 0, 0}, '{0, 0, 0}};
    vt_cfg.ctrl = 32'd1 << CTRL_REF_PB;
    vt_cfg.ref0 = {16'd0, 8'd255, 4'd8, 4'd8};
    vt_bring_up();
    vt_phy_offset(0);
    vt_reg_wr(REG_MAINT_WIN, {8'd0, 8'd15, 8'd1, 8'd1});
    vt_cfg.ctrl = (32'd1 << CTRL_REF_EN) | (32'd1 << CTRL_REF_PB);
    for (int ch = 0; ch < 2; ch++) vt_dev(ch).start_refresh_check($time, 1'b1, 8, 8);
    vt_rv_start();
    vt_rv_ctrl(vt_cfg.ctrl);
    for (int round = 0; round < VT_SK_PAY_ROUNDS; round++) begin
      longint stop = vt_cycle + longint'($urandom_range(2000, 1200));
      longint from;
      longint opened [2] = '{-1, -1};

      // Read stream to keep both channels busy, then one read per bank
      while (vt_cycle < stop) begin
        if (get_agent(1).outstanding() < 16)
          for (int ch = 0; ch < 2; ch++)
            void'(vt_rv_read(1, ch, 4'($urandom_range(15)), 16'($urandom_range(4000, 100)), 6'($urandom_range(63)),
                             int'($urandom_range(15))));
        vt_cycles(8);
      end
      vt_wait_idle(100000, "read stream");
      for (int ch = 0; ch < 2; ch++)
        for (int b = 0; b < 16; b++) void'(vt_rv_read(0, ch, 4'(b), 16'(3000 + 16 * round + b), 6'(b), b % 8));
      vt_wait_idle(100000, "one read per bank");
      for (int ch = 0; ch < 2; ch++) begin
        int open = 0;
        for (int b = 0; b < 16; b++) open += int'(vt_dev(ch).bank_open[b]);
        $display("NOTE refpb_pre round %0d channel %0d: %0d banks open, debt %0d at the update request", round, ch, open,
                 vt_fw_debt(ch));
      end

      // Update request on both channels
      from = vt_cycle;
      g_phy[0].u_phy.request_update(100);
      g_phy[1].u_phy.request_update(100);
      for (int n = 0; n < 20000 && (opened[0] < 0 || opened[1] < 0); n++) begin
        @(posedge clk);
        for (int ch = 0; ch < 2; ch++) if (phy_upd_ack[ch] && opened[ch] < 0) opened[ch] = vt_cycle;
      end
      for (int ch = 0; ch < 2; ch++)
        if (opened[ch] < 0) vt_fail($sformatf("round %0d: the update window of channel %0d did not open", round, ch));
        else vt_sk_pay_check(round, ch, from, opened[ch]);
      for (int n = 0; n < 20000 && !(phy_upd_req == '0 && phy_upd_ack == '0); n++) @(posedge clk);
    end
    for (int ch = 0; ch < 2; ch++) begin
      $display("RESULT review_refpb_pre channel %0d: %0d payments, %0d commands checked, %0d PRE after a REFPB", ch,
               vt_sk_pay[ch].pays, vt_sk_pay[ch].checked, vt_sk_pay[ch].late_pre);
      // The case is provoked only where a PRE followed a REFPB.
      if (vt_sk_pay[ch].late_pre == 0) vt_fail($sformatf("channel %0d: no PRE followed a REFPB in a payment", ch));
    end
    vt_finish();
  endtask

  // ==========================================================================
  // Test list
  // ==========================================================================
  `VT_TEST("sr_urgent_display_sp1", 600000, vt_test_sk_wake(1))
  `VT_TEST("sr_urgent_display_sp2", 600000, vt_test_sk_wake(2))
  `VT_TEST("sr_urgent_display_sp3", 600000, vt_test_sk_wake(3))
  `VT_TEST("review_refpb_pre",      400000, vt_test_sk_refpb_pre())
