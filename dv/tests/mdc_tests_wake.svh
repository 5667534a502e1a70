// ============================================================================
// mdc_tests_wake.svh : power-state entry rule and power-down wake bound
// ============================================================================

  // ==========================================================================
  // Wake latency of section 15.1
  // ==========================================================================
  // Exit command bound after the AR handshake, from tCKE or tSR
  function automatic int vt_wk_exit_by(int enter_min);
    return (enter_min + 4 < 10) ? 10 : enter_min + 4;
  endfunction

  // Charged latency bound, with its floor of 14 cycles
  function automatic int vt_wk_charge(int enter_min, int exit_wait);
    int charge = vt_wk_exit_by(enter_min) + exit_wait;
    return (charge < 14) ? 14 : charge;
  endfunction

  function automatic bit vt_wk_allowed(int charge, int lat);
    return (lat == 8'hFF) || (charge <= 16 * lat);
  endfunction

  // Term that sets the charged latency
  function automatic string vt_wk_term(int enter_min, int exit_wait, bit self_refresh);
    if (vt_wk_exit_by(enter_min) + exit_wait < 14) return "floor 14";
    if (enter_min + 4 < 10) return "max(..., 10)";
    return self_refresh ? "tSR + 4" : "tCKE + 4";
  endfunction

  // Last traffic command of a channel at or after a cycle, or -1
  function automatic int vt_wk_last_traffic(int ch, longint from);
    int found = -1;
    foreach (vt_rv_log[ch][i])
      if (vt_rv_log[ch][i].at >= from &&
          (vt_rv_log[ch][i].op == MDC_OP_ACT || mdc_dev_model::is_col(vt_rv_log[ch][i].op) ||
           vt_rv_log[ch][i].op == MDC_OP_PRE))
        found = i;
    return found;
  endfunction

  // ==========================================================================
  // Entry rule at the boundary of PWR1
  // ==========================================================================
  // Each case programs tCKE and tXP, or tSR and tXSR, so that the charged
  // latency of section 15.1 lies exactly on 16 * LAT_Un (entry allowed) or
  // one cycle above it while tCKE + tXP or tSR + tXSR is still within it
  // (entry refused). Where the floor of 14 decides, no LAT_Un gives a charge
  // one above it, so the refused floor case uses LAT_Un 0 with the timing
  // values at 0. The cases run in turn on set points 0 to 3, each after a
  // switch under traffic to a set rewritten while it was inactive. The
  // urgency level rotates, and the other levels of PWR1 are given the
  // opposite outcome, so an entry decided by another level fails the case.
  // Refresh, ZQ calibration and MR4 polling are off, so F, Z and M of
  // section 15.2 are 0 and nothing but traffic leaves a power state.
  localparam int        VT_WK_CASES    = 12;
  localparam int        VT_WK_WATCH    = 4000;
  localparam bit [31:0] VT_WK_PWR0     = {16'd200, 16'd48};
  localparam int        VT_WK_PD_IDLE  = 48;
  localparam int        VT_WK_SR_IDLE  = 200;
  localparam int        VT_WK_SR_TCKE  = 3;
  localparam int        VT_WK_SR_TXP   = 3;

  typedef struct {
    bit self_refresh;
    int enter_min;
    int exit_wait;
    int lat;
  } vt_wk_case_t;

  vt_wk_case_t vt_wk_cases [VT_WK_CASES];

  // Timing set of a case on a set point
  function automatic mdc_timing_set vt_wk_set(int sp, vt_wk_case_t k);
    mdc_timing_set s = vt_ts[sp].copy();
    if (k.self_refresh) begin
      s.tsr  = k.enter_min;
      s.txsr = k.exit_wait;
      s.tcke = VT_WK_SR_TCKE;
      s.txp  = VT_WK_SR_TXP;
    end else begin
      s.tcke = k.enter_min;
      s.txp  = k.exit_wait;
    end
    s.pack();
    return s;
  endfunction

  // PWR1 with the case level at its LAT and every other level opposite
  function automatic bit [31:0] vt_wk_pwr1(int level, int lat, bit allow);
    bit [31:0] value = allow ? 32'h0000_0000 : 32'hFFFF_FFFF;
    value[8*level+:8] = 8'(lat);
    return value;
  endfunction

  // Entry bounds of section 15.2 with F, Z and M at 0
  function automatic int vt_wk_data_time(mdc_timing_set s);
    int rd = int'(s.rdly + s.rwin);
    return ((rd > int'(s.wdly)) ? rd : int'(s.wdly)) + 2;
  endfunction

  function automatic int vt_wk_sr_window(mdc_timing_set s);
    int p = int'(s.tcke + s.txp);
    if (int'(s.trpab) > p) p = int'(s.trpab);
    return vt_wk_data_time(s) + p + 16;
  endfunction

  function automatic int vt_wk_pd_window(mdc_timing_set s);
    return vt_wk_data_time(s) + int'(s.trpab) + 16;
  endfunction

  int vt_wk_entered;
  int vt_wk_held;
  int vt_wk_fallback;

  // Outcome of one entry command on one channel after its last traffic command
  function automatic void vt_wk_expect(int i, int ch, bit [4:0] op, bit expect_entry, longint c, longint by);
    int idx = vt_rv_find(ch, op, c + 1);
    if (expect_entry) begin
      if (idx < 0)
        vt_fail($sformatf("case %0d channel %0d: no %s after the last traffic command at %0d, bound %0d (section 15.2)",
                          i, ch, mdc_dev_model::op_name(op), c, by));
      else if (vt_rv_log[ch][idx].at > by)
        vt_fail($sformatf("case %0d channel %0d: %s at %0d, after the entry bound %0d (section 15.2)", i, ch,
                          mdc_dev_model::op_name(op), vt_rv_log[ch][idx].at, by));
      else $display("RESULT wake_lat_rule case %0d channel %0d: %s at %0d, last traffic command %0d, bound %0d", i, ch,
                    mdc_dev_model::op_name(op), vt_rv_log[ch][idx].at, c, by);
    end else begin
      if (idx >= 0)
        vt_fail($sformatf("case %0d channel %0d: %s at %0d, %0d cycles after the last traffic command, entry not allowed (section 15)",
                          i, ch, mdc_dev_model::op_name(op), vt_rv_log[ch][idx].at, vt_rv_log[ch][idx].at - c));
      else $display("RESULT wake_lat_rule case %0d channel %0d: no %s in %0d idle cycles after the last traffic command at %0d",
                    i, ch, mdc_dev_model::op_name(op), vt_cycle - c, c);
    end
  endfunction

  // One case: set, levels, wake reads and the idle time that follows
  task automatic vt_wk_rule_case(int i);
    vt_wk_case_t   k = vt_wk_cases[i];
    int            sp = i % MDC_NUM_FSP;
    int            level = i % 4;
    mdc_timing_set s = vt_wk_set(sp, k);
    int            charge = vt_wk_charge(k.enter_min, k.exit_wait);
    int            compared = k.enter_min + k.exit_wait;
    bit            allow = vt_wk_allowed(charge, k.lat);
    bit            pd_allow = vt_wk_allowed(vt_wk_charge(VT_WK_SR_TCKE, VT_WK_SR_TXP), k.lat);
    bit [31:0]     ctrl = vt_fw_bit(CTRL_PD_EN) | (k.self_refresh ? vt_fw_bit(CTRL_SR_EN) : 32'd0);
    mdc_addr_map   map = get_ref().map;
    mdc_axi_txn    r [2];
    longint        start;
    longint        quiet;

    $display("NOTE wake_lat_rule case %0d, set point %0d, urgency %0d: %s, %s %0d %s %0d, charged %0d (%s), old compared value %0d, LAT_U%0d %0d (%0d cycles), entry %s",
             i, sp, level, k.self_refresh ? "self-refresh" : "power-down only", k.self_refresh ? "tSR" : "tCKE",
             k.enter_min, k.self_refresh ? "tXSR" : "tXP", k.exit_wait, charge,
             vt_wk_term(k.enter_min, k.exit_wait, k.self_refresh), compared, level, k.lat, 16 * k.lat,
             allow ? "allowed" : "refused");

    // The case must sit on the boundary it is meant to test
    if (allow && charge != 16 * k.lat && charge != 14)
      vt_fail($sformatf("case %0d: charged %0d is neither 16 * LAT nor the floor", i, charge));
    if (!allow && k.lat != 0 && charge != 16 * k.lat + 1)
      vt_fail($sformatf("case %0d: charged %0d is not one above 16 * LAT", i, charge));
    if (!allow && compared > 16 * k.lat)
      vt_fail($sformatf("case %0d: the old compared value %0d already exceeds 16 * LAT", i, compared));

    // Rewrite the set while it is inactive, then switch to it
    if (i >= MDC_NUM_FSP) begin
      vt_fw_write_shadow(sp, s);
      vt_reg_wr(REG_COMMIT, vt_fw_bit(sp));
      vt_fw_commit[sp] = s.copy();
      for (int ch = 0; ch < 2; ch++) vt_dev(ch).set_tset(sp, s);
    end
    axi2_urgency = 2'(level);
    vt_reg_wr(REG_PWR1, vt_wk_pwr1(level, k.lat, allow));
    vt_rv_ctrl(ctrl);

    // Traffic runs across the switch, because its overhead is counted up to
    // the first command under the new set and an idle channel would add its
    // idle time.
    if (i > 0) begin
      vt_fw_traffic_start();
      vt_cycles(200);
      vt_fw_switch(sp);
      vt_cycles(100);
      vt_fw_traffic_stop();
      vt_wait_idle(100000, "traffic around the switch");
    end

    // One read per channel, then a long idle time
    start = vt_cycle;
    for (int ch = 0; ch < 2; ch++) r[ch] = get_agent(0).read(6'(ch), 32'(map.encode(ch, 4'(i % 8), 16'(300 + i), 6'(0))), 1);
    for (int ch = 0; ch < 2; ch++) vt_wait_txn(r[ch], 20000);
    quiet = vt_cycle + longint'(VT_WK_SR_IDLE + vt_wk_sr_window(s) + VT_WK_WATCH);
    while (vt_cycle < quiet) @(posedge clk);

    for (int ch = 0; ch < 2; ch++) begin
      int     last = vt_wk_last_traffic(ch, start);
      longint c;
      if (last < 0) begin
        vt_fail($sformatf("case %0d channel %0d: no traffic command for the wake read", i, ch));
        continue;
      end
      c = vt_rv_log[ch][last].at;
      if (k.self_refresh) begin
        vt_wk_expect(i, ch, MDC_OP_SRE, allow, c, c + longint'(VT_WK_SR_IDLE + vt_wk_sr_window(s)));
        if (!allow) vt_wk_expect(i, ch, MDC_OP_PDE, pd_allow, c, c + longint'(VT_WK_PD_IDLE + vt_wk_pd_window(s)));
        if (!allow && pd_allow) vt_wk_fallback++;
      end else begin
        vt_wk_expect(i, ch, MDC_OP_PDE, allow, c, c + longint'(VT_WK_PD_IDLE + vt_wk_pd_window(s)));
        vt_wk_expect(i, ch, MDC_OP_SRE, 1'b0, c, 0);
      end
      if (allow) vt_wk_entered++;
      else vt_wk_held++;
    end
  endtask

  task automatic vt_test_wk_rule();
    vt_wk_cases = '{'{1'b0, 3, 3, 1}, '{1'b0, 5, 6, 1}, '{1'b0, 5, 7, 1}, '{1'b0, 12, 16, 2}, '{1'b0, 12, 17, 2},
                    '{1'b0, 0, 0, 0}, '{1'b1, 2, 2, 1}, '{1'b1, 3, 22, 2}, '{1'b1, 3, 23, 2}, '{1'b1, 9, 179, 12},
                    '{1'b1, 9, 180, 12}, '{1'b1, 0, 0, 0}};
    vt_wk_entered  = 0;
    vt_wk_held     = 0;
    vt_wk_fallback = 0;
    for (int sp = 0; sp < MDC_NUM_FSP; sp++) vt_ts[sp] = vt_wk_set(sp, vt_wk_cases[sp]);
    vt_fw_start(0, VT_FW_CAL_OFF, VT_FW_CAL_OFF);
    vt_phy_offset(0);
    vt_knobs(0, 0, 100, 100);
    vt_reg_wr(REG_PWR0, VT_WK_PWR0);
    vt_rv_start();
    for (int i = 0; i < VT_WK_CASES; i++) vt_wk_rule_case(i);
    axi2_urgency = 2'd0;
    $display("RESULT wake_lat_rule: %0d cases, %0d channel entries allowed, %0d held off, %0d of them in power-down instead of self-refresh",
             VT_WK_CASES, vt_wk_entered, vt_wk_held, vt_wk_fallback);
    vt_fw_summary(VT_WK_CASES - 1);
    vt_finish();
  endtask

  // ==========================================================================
  // Urgent display read at power-down entry
  // ==========================================================================
  // Power-down row of section 15.1 at the top set point, with CTRL.SR_EN 0
  // and refresh on. A calibration read finds the gap from the last read beat
  // to PDE. Each round then places the AR handshake h of a one-chunk read on
  // port 2 at an offset from the predicted PDE, a few before it so that the
  // read races the entry and most after it. A round is checked when a PDE
  // went out after the round started and before the read's RD.
  localparam bit [31:0] VT_WK_PD_PWR0   = {16'hFFFF, 16'd48};
  localparam int        VT_WK_PD_ROUNDS = 24;

  int  vt_wk_pd_offsets [VT_WK_PD_ROUNDS] = '{-4, -3, -2, -1, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 13, 16, 20, 28, 40, 64, 100, 160};
  int  vt_wk_pd_rounds;
  int  vt_wk_pd_before;
  int  vt_wk_pd_raced;
  int  vt_wk_pd_missed;
  int  vt_wk_pd_worst;
  int  vt_wk_pd_worst_exit;

  // One urgent read against the power-down bound
  task automatic vt_wk_pd_round(int k, int ch, int level, longint start, mdc_timing_set s, int lat);
    int          exit_by = vt_wk_exit_by(int'(s.tcke));
    int          bound = vt_wk_charge(int'(s.tcke), int'(s.txp));
    mdc_addr_map map = get_ref().map;
    mdc_axi_txn  r;
    longint      h;
    longint      rd_at = -1;
    longint      exit_at;
    longint      charged;
    int          entry = -1;
    int          leave;
    int          first;
    r = get_agent(2).read(6'(k % 16), 32'(map.encode(ch, 4'(k % 8), 16'(400 + k), 6'(k % 8))), 1);
    vt_wait_txn(r, 20000);
    vt_cycles(2);
    h = r.t_addr;
    rd_at = -1;
    foreach (vt_rv_log[ch][i])
      if (vt_rv_log[ch][i].at > h && vt_rv_log[ch][i].op == MDC_OP_RD) begin
        rd_at = vt_rv_log[ch][i].at;
        break;
      end
    if (rd_at < 0) begin
      vt_fail($sformatf("round %0d: no RD on channel %0d after the AR handshake at %0d", k, ch, h));
      return;
    end
    foreach (vt_rv_log[ch][i]) begin
      vt_rv_cmd_t c = vt_rv_log[ch][i];
      if (c.at >= start && c.at < rd_at && c.op == MDC_OP_PDE) begin
        if (c.at > h + 4)
          vt_fail($sformatf("round %0d channel %0d: PDE at h+%0d while the urgent read waits (section 15.1)", k, ch,
                            c.at - h));
        entry = i;
      end
    end
    if (entry < 0) begin
      vt_wk_pd_missed++;
      $display("RESULT pd_urgent_display round %0d channel %0d urgency %0d: AR at %0d, no PDE, read latency %0d", k, ch,
               level, h, r.t_resp - r.t_addr);
      return;
    end
    leave = vt_rv_find(ch, MDC_OP_PDX, vt_rv_log[ch][entry].at + 1);
    first = -1;
    if (leave >= 0)
      foreach (vt_rv_log[ch][i])
        if (vt_rv_log[ch][i].at > vt_rv_log[ch][leave].at) begin
          first = i;
          break;
        end
    if (leave < 0 || first < 0 || vt_rv_log[ch][leave].at > rd_at) begin
      vt_fail($sformatf("round %0d channel %0d: PDE at %0d and no PDX before the read's RD at %0d", k, ch,
                        vt_rv_log[ch][entry].at, rd_at));
      return;
    end
    exit_at = vt_rv_log[ch][leave].at;
    charged = vt_rv_log[ch][first].at - h;
    vt_wk_pd_rounds++;
    if (vt_rv_log[ch][entry].at < h) vt_wk_pd_before++;
    else vt_wk_pd_raced++;
    if (int'(charged) > vt_wk_pd_worst) vt_wk_pd_worst = int'(charged);
    if (int'(exit_at - h) > vt_wk_pd_worst_exit) vt_wk_pd_worst_exit = int'(exit_at - h);
    $display("RESULT pd_urgent_display round %0d channel %0d urgency %0d: AR at %0d, PDE at h%s%0d, PDX at h+%0d (bound h+%0d), first command %0d, charged %0d, bound %0d",
             k, ch, level, h, (vt_rv_log[ch][entry].at < h) ? "-" : "+",
             (vt_rv_log[ch][entry].at < h) ? h - vt_rv_log[ch][entry].at : vt_rv_log[ch][entry].at - h, exit_at - h,
             exit_by, vt_rv_log[ch][first].at, charged, bound);
    if (exit_at > h + longint'(exit_by))
      vt_fail($sformatf("round %0d channel %0d: PDX %0d cycles after the AR handshake, at most %0d (section 15.1)", k, ch,
                        exit_at - h, exit_by));
    if (charged > longint'(bound))
      vt_fail($sformatf("round %0d channel %0d: wake latency %0d charged to an urgent read, bound %0d (section 15.1)", k,
                        ch, charged, bound));
    if (charged > longint'(16 * lat))
      vt_fail($sformatf("round %0d channel %0d: wake latency %0d charged, above 16 * LAT_U%0d = %0d", k, ch, charged,
                        level, 16 * lat));
  endtask

  task automatic vt_test_wk_pd_urgent();
    mdc_timing_set s;
    mdc_addr_map   map;
    int            lat;
    int            total;
    vt_cfg.ctrl = vt_fw_bit(CTRL_REF_EN);
    vt_fw_start(vt_fw_bit(CTRL_PD_EN), VT_FW_CAL_OFF, VT_FW_CAL_OFF);
    vt_phy_offset(0);
    vt_knobs(0, 0, 100, 100);
    vt_knobs(2, 0, 100, 100);
    s   = vt_fw_commit[0];
    map = get_ref().map;
    lat = (vt_wk_charge(int'(s.tcke), int'(s.txp)) + 15) / 16;
    vt_reg_wr(REG_PWR0, VT_WK_PD_PWR0);
    vt_reg_wr(REG_PWR1, {8'(lat), 8'(lat), 8'hFF, 8'hFF});
    $display("NOTE pd_urgent_display: tCKE %0d tXP %0d, PDX by h+%0d, charge bound %0d, LAT_U2 and LAT_U3 %0d (%0d cycles)",
             s.tcke, s.txp, vt_wk_exit_by(int'(s.tcke)), vt_wk_charge(int'(s.tcke), int'(s.txp)), lat, 16 * lat);
    vt_rv_start();
    vt_wk_pd_rounds     = 0;
    vt_wk_pd_before     = 0;
    vt_wk_pd_raced      = 0;
    vt_wk_pd_missed     = 0;
    vt_wk_pd_worst      = -1;
    vt_wk_pd_worst_exit = -1;

    for (int ch = 0; ch < 2; ch++) begin
      mdc_axi_txn w;
      longint     gap;
      longint     call_lag;
      longint     called;
      int         idx;

      // Calibration: last read beat to PDE, and read call to AR handshake
      axi2_urgency = 2'd2;
      @(negedge clk);
      called = vt_cycle;
      w = get_agent(0).read(6'(40), 32'(map.encode(ch, 4'(3), 16'(380), 6'(0))), 1);
      vt_wait_txn(w, 20000);
      call_lag = w.t_addr - called;
      vt_rv_wait_op(ch, MDC_OP_PDE, vt_rv_rd_beat[ch], 20000, idx);
      gap = vt_rv_log[ch][idx].at - vt_rv_rd_beat[ch];
      $display("NOTE pd_urgent_display channel %0d: PDE %0d cycles after the last read beat, AR %0d cycles after the call",
               ch, gap, call_lag);

      foreach (vt_wk_pd_offsets[j]) begin
        int     k = ch * VT_WK_PD_ROUNDS + j;
        int     level = 2 + j % 2;
        longint start;
        longint predicted;
        axi2_urgency = 2'(level);
        w = get_agent(0).read(6'(41), 32'(map.encode(ch, 4'(3), 16'(381 + j), 6'(0))), 1);
        vt_wait_txn(w, 20000);
        start     = vt_cycle;
        predicted = vt_rv_rd_beat[ch] + gap;
        while (vt_cycle < predicted + longint'(vt_wk_pd_offsets[j]) - call_lag) @(negedge clk);
        vt_wk_pd_round(k, ch, level, start, s, lat);
        vt_wait_idle(100000, "urgent read");
      end
    end
    axi2_urgency = 2'd0;

    total = 2 * VT_WK_PD_ROUNDS;
    $display("RESULT pd_urgent_display: %0d rounds, %0d checked, %0d with PDE before the AR handshake, %0d with PDE at or after it, %0d without PDE",
             total, vt_wk_pd_rounds, vt_wk_pd_before, vt_wk_pd_raced, vt_wk_pd_missed);
    $display("RESULT pd_urgent_display: worst exit h+%0d (bound h+%0d), worst charge %0d (bound %0d, 16 * LAT %0d)",
             vt_wk_pd_worst_exit, vt_wk_exit_by(int'(s.tcke)), vt_wk_pd_worst, vt_wk_charge(int'(s.tcke), int'(s.txp)),
             16 * lat);

    // Only rounds that passed through power-down check the bound.
    if (2 * vt_wk_pd_before <= total)
      vt_fail($sformatf("only %0d of %0d rounds were in power-down before the AR handshake", vt_wk_pd_before, total));
    if (vt_wk_pd_raced == 0) vt_fail("no PDE went out at or after the AR handshake, so the race was not reached");
    vt_fw_summary(0);
    vt_finish();
  endtask

  // ==========================================================================
  // One urgent read against either row of section 15.1
  // ==========================================================================
  // The round takes the last PDE or SRE of the channel before the read's RD.
  // One after h+4 broke the hold-off of the read. One whose exit went out
  // before h left the channel awake at h, and nothing is charged. Otherwise
  // the exit and the first command after it are checked against the row of
  // that state and against 16 * LAT_Un.
  typedef struct {
    int rounds;
    int raced;
    int awake;
    int worst;
    int worst_exit;
  } vt_wk_tally_t;

  // Tallies of the self-refresh (0) and power-down (1) rows
  vt_wk_tally_t vt_wk_tally [2];
  int           vt_wk_lag;

  function automatic void vt_wk_tally_clear();
    vt_wk_tally = '{'{0, 0, 0, -1, -1}, '{0, 0, 0, -1, -1}};
  endfunction

  // Call time that lands the next AR handshake on a target cycle
  task automatic vt_wk_wait_for(longint target);
    while (vt_cycle < target - longint'(vt_wk_lag)) @(negedge clk);
  endtask

  task automatic vt_wk_round(string what, int k, int ch, int level, mdc_timing_set s, int lat, longint target,
                             output int row);
    mdc_addr_map map = get_ref().map;
    mdc_axi_txn  r;
    longint      called = vt_cycle;
    longint      h;
    longint      rd_at = -1;
    int          entry = -1;
    int          leave;
    int          first;
    bit          self_refresh;
    int          exit_by;
    int          bound;
    longint      exit_at;
    longint      charged;
    string       place;
    row = -1;
    r = get_agent(2).read(6'(k % 16), 32'(map.encode(ch, 4'(k % 8), 16'(500 + k % 200), 6'(k % 8))), 1);
    vt_wait_txn(r, 20000);
    vt_cycles(2);
    h         = r.t_addr;
    vt_wk_lag = int'(h - called);
    place     = $sformatf("AR at %0d (target %0d)", h, target);
    foreach (vt_rv_log[ch][i])
      if (vt_rv_log[ch][i].at > h && vt_rv_log[ch][i].op == MDC_OP_RD) begin
        rd_at = vt_rv_log[ch][i].at;
        break;
      end
    if (rd_at < 0) begin
      vt_fail($sformatf("%s round %0d: no RD on channel %0d after the AR handshake at %0d", what, k, ch, h));
      return;
    end

    // Last entry command before the read's RD
    foreach (vt_rv_log[ch][i])
      if (vt_rv_log[ch][i].at < rd_at && (vt_rv_log[ch][i].op == MDC_OP_PDE || vt_rv_log[ch][i].op == MDC_OP_SRE))
        entry = i;
    if (entry >= 0 && vt_rv_log[ch][entry].at > h + 4) begin
      vt_fail($sformatf("%s round %0d channel %0d: %s at h+%0d while the urgent read waits (section 15.1)", what, k, ch,
                        mdc_dev_model::op_name(vt_rv_log[ch][entry].op), vt_rv_log[ch][entry].at - h));
      return;
    end
    if (entry < 0) begin
      $display("RESULT %s round %0d channel %0d urgency %0d: %s, no power state, read latency %0d", what, k, ch, level,
               place, r.t_resp - r.t_addr);
      return;
    end
    self_refresh = vt_rv_log[ch][entry].op == MDC_OP_SRE;
    exit_by      = vt_wk_exit_by(int'(self_refresh ? s.tsr : s.tcke));
    bound        = vt_wk_charge(int'(self_refresh ? s.tsr : s.tcke), int'(self_refresh ? s.txsr : s.txp));
    leave        = vt_rv_find(ch, self_refresh ? MDC_OP_SRX : MDC_OP_PDX, vt_rv_log[ch][entry].at + 1);
    first        = -1;
    if (leave >= 0)
      foreach (vt_rv_log[ch][i])
        if (vt_rv_log[ch][i].at > vt_rv_log[ch][leave].at) begin
          first = i;
          break;
        end
    if (leave < 0 || first < 0 || vt_rv_log[ch][leave].at > rd_at) begin
      vt_fail($sformatf("%s round %0d channel %0d: %s at %0d and no exit before the read's RD at %0d", what, k, ch,
                        mdc_dev_model::op_name(vt_rv_log[ch][entry].op), vt_rv_log[ch][entry].at, rd_at));
      return;
    end
    exit_at = vt_rv_log[ch][leave].at;
    if (exit_at < h) begin
      vt_wk_tally[self_refresh ? 0 : 1].awake++;
      $display("RESULT %s round %0d channel %0d urgency %0d: %s, %s at h-%0d, %s at h-%0d, awake, read latency %0d",
               what, k, ch, level, place, mdc_dev_model::op_name(vt_rv_log[ch][entry].op), h - vt_rv_log[ch][entry].at,
               mdc_dev_model::op_name(vt_rv_log[ch][leave].op), h - exit_at, r.t_resp - r.t_addr);
      return;
    end

    // Charged rows
    row     = self_refresh ? 0 : 1;
    charged = vt_rv_log[ch][first].at - h;
    vt_wk_tally[row].rounds++;
    if (vt_rv_log[ch][entry].at >= h) vt_wk_tally[row].raced++;
    if (int'(charged) > vt_wk_tally[row].worst) vt_wk_tally[row].worst = int'(charged);
    if (int'(exit_at - h) > vt_wk_tally[row].worst_exit) vt_wk_tally[row].worst_exit = int'(exit_at - h);
    $display("RESULT %s round %0d channel %0d urgency %0d: %s, %s at h%s%0d, %s at h+%0d (bound h+%0d), first command %s at %0d, charged %0d, bound %0d",
             what, k, ch, level, place, mdc_dev_model::op_name(vt_rv_log[ch][entry].op),
             (vt_rv_log[ch][entry].at < h) ? "-" : "+",
             (vt_rv_log[ch][entry].at < h) ? h - vt_rv_log[ch][entry].at : vt_rv_log[ch][entry].at - h,
             mdc_dev_model::op_name(vt_rv_log[ch][leave].op), exit_at - h, exit_by,
             mdc_dev_model::op_name(vt_rv_log[ch][first].op), vt_rv_log[ch][first].at, charged, bound);
    if (exit_at > h + longint'(exit_by))
      vt_fail($sformatf("%s round %0d channel %0d: %s %0d cycles after the AR handshake, at most %0d (section 15.1)", what,
                        k, ch, mdc_dev_model::op_name(vt_rv_log[ch][leave].op), exit_at - h, exit_by));
    if (charged > longint'(bound))
      vt_fail($sformatf("%s round %0d channel %0d: wake latency %0d charged to an urgent read, bound %0d (section 15.1)",
                        what, k, ch, charged, bound));
    if (charged > longint'(16 * lat))
      vt_fail($sformatf("%s round %0d channel %0d: wake latency %0d charged, above 16 * LAT_U%0d = %0d", what, k, ch,
                        charged, level, 16 * lat));
  endtask

  // ==========================================================================
  // Urgent display read around a refresh in power-down
  // ==========================================================================
  // Power-down row at the top set point with CTRL.SR_EN 0 and all-bank
  // refresh on. Once the pull-ins have taken the debt to -PULLIN, each due
  // takes an idle channel out of power-down for one REFAB, and the channel
  // enters power-down again at once after tRFCab. Each round places the AR
  // handshake of a one-chunk read on port 2 at an offset from the PDX of a
  // predicted due (exit rounds) or from the PDE that follows its REFAB
  // (entry rounds). The dues are predicted from the tick, one round per due.
  localparam int VT_WK_RF_EXITS   = 8;
  localparam int VT_WK_RF_ENTRIES = 10;

  int vt_wk_rf_exit_offsets  [VT_WK_RF_EXITS]   = '{-12, -8, -5, -2, -1, 0, 1, 3};
  int vt_wk_rf_entry_offsets [VT_WK_RF_ENTRIES] = '{-6, -4, -3, -2, -1, 0, 1, 2, 4, 20};

  // PDX, REFAB and PDE of the first refresh from power-down after a cycle
  task automatic vt_wk_rf_event(int ch, longint from, output longint pdx, output longint refab, output longint pde);
    int idx;
    vt_rv_wait_op(ch, MDC_OP_PDX, from, 20000, idx);
    pdx = vt_rv_log[ch][idx].at;
    vt_rv_wait_op(ch, MDC_OP_REFAB, pdx, 2000, idx);
    refab = vt_rv_log[ch][idx].at;
    vt_rv_wait_op(ch, MDC_OP_PDE, refab, 2000, idx);
    pde = vt_rv_log[ch][idx].at;
  endtask

  task automatic vt_test_wk_pd_refresh();
    mdc_timing_set s;
    mdc_addr_map   map;
    int            lat;
    int            period;
    int            total = 0;
    int            exit_charged = 0;
    int            entry_charged = 0;
    vt_cfg.ctrl = vt_fw_bit(CTRL_REF_EN);
    vt_fw_start(vt_fw_bit(CTRL_PD_EN), VT_FW_CAL_OFF, VT_FW_CAL_OFF);
    vt_phy_offset(0);
    vt_knobs(0, 0, 100, 100);
    vt_knobs(2, 0, 100, 100);
    s      = vt_fw_commit[0];
    map    = get_ref().map;
    lat    = (vt_wk_charge(int'(s.tcke), int'(s.txp)) + 15) / 16;
    period = int'(s.tick) * int'(s.refiab);
    vt_reg_wr(REG_PWR0, VT_WK_PD_PWR0);
    vt_reg_wr(REG_PWR1, {8'(lat), 8'(lat), 8'hFF, 8'hFF});
    $display("NOTE pd_urgent_display_ref: tCKE %0d tXP %0d tRFCab %0d, PDX by h+%0d, charge bound %0d, LAT_U2 and LAT_U3 %0d (%0d cycles), a due every %0d cycles",
             s.tcke, s.txp, s.trfcab, vt_wk_exit_by(int'(s.tcke)), vt_wk_charge(int'(s.tcke), int'(s.txp)), lat,
             16 * lat, period);
    vt_rv_start();
    vt_wk_tally_clear();

    // Call lag of port 2, outside urgency
    begin
      mdc_axi_txn w;
      longint     called;
      axi2_urgency = 2'd0;
      @(negedge clk);
      called = vt_cycle;
      w = get_agent(2).read(6'(60), 32'(map.encode(0, 4'(2), 16'(480), 6'(0))), 1);
      vt_wait_txn(w, 20000);
      vt_wk_lag = int'(w.t_addr - called);
      vt_wait_idle(100000, "call lag read");
    end
    axi2_urgency = 2'd2;
    vt_cycles(period);

    for (int ch = 0; ch < 2; ch++) begin
      longint pdx [2];
      longint refab [2];
      longint pde [2];
      longint gap_pde;
      longint due;

      // Two refreshes from power-down in a row
      vt_wk_rf_event(ch, vt_cycle, pdx[0], refab[0], pde[0]);
      vt_wk_rf_event(ch, pde[0], pdx[1], refab[1], pde[1]);
      gap_pde = pde[1] - pdx[1];
      $display("NOTE pd_urgent_display_ref channel %0d: PDX %0d apart, REFAB at PDX+%0d, PDE at PDX+%0d, port 2 lag %0d",
               ch, pdx[1] - pdx[0], refab[1] - pdx[1], gap_pde, vt_wk_lag);
      if (pdx[1] - pdx[0] != longint'(period))
        vt_fail($sformatf("channel %0d: refreshes from power-down %0d cycles apart, not one per due (%0d)", ch,
                          pdx[1] - pdx[0], period));
      due = pdx[1];

      for (int j = 0; j < VT_WK_RF_EXITS + VT_WK_RF_ENTRIES; j++) begin
        bit     exit_round = j < VT_WK_RF_EXITS;
        int     offset = exit_round ? vt_wk_rf_exit_offsets[j] : vt_wk_rf_entry_offsets[j-VT_WK_RF_EXITS];
        int     k = ch * (VT_WK_RF_EXITS + VT_WK_RF_ENTRIES) + j;
        int     level = 2 + j % 2;
        int     row;
        longint target;
        while (due < vt_cycle + 200) due += longint'(period);
        target = due + offset + (exit_round ? 0 : gap_pde);
        axi2_urgency = 2'(level);
        vt_wk_wait_for(target);
        vt_wk_round(exit_round ? "pd_urgent_display_ref exit" : "pd_urgent_display_ref entry", k, ch, level, s, lat,
                    target, row);
        total++;
        if (row == 1 && exit_round) exit_charged++;
        if (row == 1 && !exit_round) entry_charged++;
        vt_wait_idle(100000, "urgent read");
      end
    end
    axi2_urgency = 2'd0;

    $display("RESULT pd_urgent_display_ref: %0d rounds, %0d charged (%0d of %0d exit rounds, %0d of %0d entry rounds), %0d awake at the AR handshake, %0d with PDE at or after it",
             total, vt_wk_tally[1].rounds, exit_charged, 2 * VT_WK_RF_EXITS, entry_charged, 2 * VT_WK_RF_ENTRIES,
             vt_wk_tally[1].awake, vt_wk_tally[1].raced);
    $display("RESULT pd_urgent_display_ref: worst exit h+%0d (bound h+%0d), worst charge %0d (bound %0d, 16 * LAT %0d)",
             vt_wk_tally[1].worst_exit, vt_wk_exit_by(int'(s.tcke)), vt_wk_tally[1].worst,
             vt_wk_charge(int'(s.tcke), int'(s.txp)), 16 * lat);

    // Only rounds that passed through power-down check the bound.
    if (2 * vt_wk_tally[1].rounds < total)
      vt_fail($sformatf("only %0d of %0d rounds were charged a power-down exit", vt_wk_tally[1].rounds, total));
    if (exit_charged == 0) vt_fail("no exit round was charged, so a read at a refresh exit was not reached");
    if (vt_wk_tally[1].raced == 0)
      vt_fail("no PDE after a refresh went out at or after the AR handshake, so the race was not reached");
    if (vt_wk_tally[0].rounds + vt_wk_tally[0].awake != 0) vt_fail("an SRE went out with CTRL.SR_EN at 0");
    vt_fw_summary(0);
    vt_finish();
  endtask

  // ==========================================================================
  // Urgent display read across self-refresh entry
  // ==========================================================================
  // Self-refresh row at the top set point. PWR1 allows self-refresh at
  // urgency levels 2 and 3 with the least margin. A calibration read finds
  // the gap from the last read beat to SRE. Each round then places the AR
  // handshake of a one-chunk read on port 2 at an offset from the predicted
  // SRE, most of them at or after it. The sweep runs twice on each channel.
  // With REF0.PULLIN at 0 the channel waits in power-down until SR_IDLE, so
  // SRE follows a PDX by about tXP, and the earliest offsets fall on that
  // PDX. With PULLIN at 8 the debt restarts at 0 at each SRX (section 12.6),
  // so the next idle time is spent on pull-ins and SRE follows a REFAB by
  // tRFCab.
  localparam int VT_WK_SR_ROUNDS = 18;

  int vt_wk_sr_offsets [VT_WK_SR_ROUNDS] = '{-12, -9, -7, -5, -4, -3, -2, -1, 0, 1, 2, 3, 4, 6, 10, 20, 40, 80};
  int vt_wk_sr_entered;

  task automatic vt_wk_sr_sweep(int ch, int pullin, mdc_timing_set s, int lat);
    mdc_addr_map map = get_ref().map;
    mdc_axi_txn  w;
    longint      gap = -1;
    longint      called;
    int          idx;
    int          start_rounds;
    int          row;

    // Calibration: last read beat to SRE, taken once two reads in a row agree
    for (int n = 0; n < 6; n++) begin
      longint last = gap;
      longint pdx_gap;
      longint ref_gap;
      int     i;
      axi2_urgency = 2'd2;
      @(negedge clk);
      called = vt_cycle;
      w = get_agent(2).read(6'(40), 32'(map.encode(ch, 4'(3), 16'(380), 6'(0))), 1);
      vt_wait_txn(w, 20000);
      vt_wk_lag = int'(w.t_addr - called);
      vt_rv_wait_op(ch, MDC_OP_SRE, vt_rv_rd_beat[ch], 20000, idx);
      gap     = vt_rv_log[ch][idx].at - vt_rv_rd_beat[ch];
      i       = vt_sk_last(ch, MDC_OP_PDX, vt_rv_rd_beat[ch], vt_rv_log[ch][idx].at);
      pdx_gap = (i < 0) ? -1 : vt_rv_log[ch][idx].at - vt_rv_log[ch][i].at;
      i       = vt_sk_last(ch, MDC_OP_REFAB, vt_rv_rd_beat[ch], vt_rv_log[ch][idx].at);
      ref_gap = (i < 0) ? -1 : vt_rv_log[ch][idx].at - vt_rv_log[ch][i].at;
      $display("NOTE sr_urgent_display_sweep channel %0d PULLIN %0d: SRE %0d cycles after the last read beat, %0d after the last PDX, %0d after the last REFAB, port 2 lag %0d",
               ch, pullin, gap, pdx_gap, ref_gap, vt_wk_lag);
      vt_wait_idle(100000, "calibration read");
      if (gap == last) break;
    end

    start_rounds = vt_wk_tally[0].rounds;
    foreach (vt_wk_sr_offsets[j]) begin
      int     k = (2 * (pullin != 0) + ch) * VT_WK_SR_ROUNDS + j;
      int     level = 2 + j % 2;
      longint target;
      axi2_urgency = 2'(level);
      w = get_agent(0).read(6'(41), 32'(map.encode(ch, 4'(3), 16'(381 + j), 6'(0))), 1);
      vt_wait_txn(w, 20000);
      target = vt_rv_rd_beat[ch] + gap + longint'(vt_wk_sr_offsets[j]);
      vt_wk_wait_for(target);
      vt_wk_round($sformatf("sr_urgent_display_sweep PULLIN %0d", pullin), k, ch, level, s, lat, target, row);
      vt_wait_idle(100000, "urgent read");
    end
    vt_wk_sr_entered = vt_wk_tally[0].rounds - start_rounds;
    $display("RESULT sr_urgent_display_sweep channel %0d PULLIN %0d: %0d of %0d rounds charged a self-refresh exit", ch,
             pullin, vt_wk_sr_entered, VT_WK_SR_ROUNDS);
    if (2 * vt_wk_sr_entered < VT_WK_SR_ROUNDS)
      vt_fail($sformatf("channel %0d PULLIN %0d: only %0d of %0d rounds entered self-refresh", ch, pullin,
                        vt_wk_sr_entered, VT_WK_SR_ROUNDS));
  endtask

  task automatic vt_test_wk_sr_sweep();
    mdc_timing_set s;
    int            lat;
    int            total = 4 * VT_WK_SR_ROUNDS;
    vt_cfg.ctrl = vt_fw_bit(CTRL_REF_EN);
    vt_cfg.ref0 = {16'd0, 8'd32, 4'd0, 4'd8};
    vt_fw_start(vt_fw_bit(CTRL_PD_EN) | vt_fw_bit(CTRL_SR_EN), VT_FW_CAL_OFF, VT_FW_CAL_OFF);
    vt_phy_offset(0);
    vt_knobs(0, 0, 100, 100);
    vt_knobs(2, 0, 100, 100);
    s   = vt_fw_commit[0];
    lat = (vt_wk_charge(int'(s.tsr), int'(s.txsr)) + 15) / 16;
    vt_reg_wr(REG_PWR0, VT_WK_PWR0);
    vt_reg_wr(REG_PWR1, {8'(lat), 8'(lat), 8'hFF, 8'hFF});
    $display("NOTE sr_urgent_display_sweep: tSR %0d tXSR %0d tRFCab %0d, SRX by h+%0d, charge bound %0d, LAT_U2 and LAT_U3 %0d (%0d cycles)",
             s.tsr, s.txsr, s.trfcab, vt_wk_exit_by(int'(s.tsr)), vt_wk_charge(int'(s.tsr), int'(s.txsr)), lat,
             16 * lat);
    vt_rv_start();
    vt_wk_tally_clear();

    for (int ch = 0; ch < 2; ch++) vt_wk_sr_sweep(ch, 0, s, lat);

    // A raised limit is taken at once by the model, and by the engine
    // outside a refresh request, so the model is never the stricter one.
    vt_cfg.ref0 = {16'd0, 8'd32, 4'd8, 4'd8};
    vt_reg_wr(REG_REF0, vt_cfg.ref0);
    for (int ch = 0; ch < 2; ch++) vt_dev(ch).ref_pullin = 8;
    for (int ch = 0; ch < 2; ch++) vt_wk_sr_sweep(ch, 8, s, lat);
    axi2_urgency = 2'd0;

    $display("RESULT sr_urgent_display_sweep: %0d rounds, %0d charged a self-refresh exit (%0d with SRE at or after the AR handshake), %0d charged a power-down exit, %0d awake",
             total, vt_wk_tally[0].rounds, vt_wk_tally[0].raced, vt_wk_tally[1].rounds,
             vt_wk_tally[0].awake + vt_wk_tally[1].awake);
    $display("RESULT sr_urgent_display_sweep: self-refresh worst exit h+%0d (bound h+%0d), worst charge %0d (bound %0d, 16 * LAT %0d)",
             vt_wk_tally[0].worst_exit, vt_wk_exit_by(int'(s.tsr)), vt_wk_tally[0].worst,
             vt_wk_charge(int'(s.tsr), int'(s.txsr)), 16 * lat);
    if (vt_wk_tally[1].rounds > 0)
      $display("RESULT sr_urgent_display_sweep: power-down worst exit h+%0d (bound h+%0d), worst charge %0d (bound %0d)",
               vt_wk_tally[1].worst_exit, vt_wk_exit_by(int'(s.tcke)), vt_wk_tally[1].worst,
               vt_wk_charge(int'(s.tcke), int'(s.txp)));

    // Only rounds that passed through self-refresh check its row.
    if (vt_wk_tally[0].raced == 0)
      vt_fail("no SRE went out at or after the AR handshake, so the race was not reached");
    vt_finish();
  endtask

  // ==========================================================================
  // Test list
  // ==========================================================================
  `VT_TEST("wake_lat_rule",           600000, vt_test_wk_rule())
  `VT_TEST("pd_urgent_display",       600000, vt_test_wk_pd_urgent())
  `VT_TEST("pd_urgent_display_ref",   600000, vt_test_wk_pd_refresh())
  `VT_TEST("sr_urgent_display_sweep", 600000, vt_test_wk_sr_sweep())
