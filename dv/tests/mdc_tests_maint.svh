// ============================================================================
// mdc_tests_maint.svh : refresh, power, calibration and QoS tests
// ============================================================================

  // ==========================================================================
  // Refresh deadlines under traffic
  // ==========================================================================
  task automatic vt_test_refresh(bit per_bank);
    bit [31:0] count;
    int        total = 0;
    int        expected;
    longint    start;
    mdc_timing_set s = vt_ts[0];
    int        interval;
    vt_cfg.ctrl = (32'd1 << CTRL_REF_EN) | (per_bank ? (32'd1 << CTRL_REF_PB) : 32'd0);
    vt_bring_up();
    for (int ch = 0; ch < 2; ch++) vt_dev(ch).start_refresh_check($time, per_bank, 8, 8);
    start    = vt_cycle;
    interval = int'((per_bank ? s.refipb : s.refiab) * ((s.tick == 0) ? 1 : s.tick));
    while (vt_cycle < start + 12 * interval * (per_bank ? 8 : 1)) begin
      for (int p = 0; p < MDC_NUM_PORTS; p++)
        if (get_agent(p).outstanding() < 8) void'(vt_random_txn(p, pct_hit(40), 32'h0C00_0000, 65536, 15, 8));
      vt_cycles(50);
    end
    vt_wait_idle(200000, "traffic under refresh");
    expected = int'((vt_cycle - start) / longint'(interval)) - 9;
    for (int ch = 0; ch < 2; ch++) begin
      vt_reg_rd(REG_CNT_BASE + REG_CNT_STRIDE * 12'(ch) + CNT_REF, count);
      $display("RESULT channel %0d issued %0d refreshes in %0d cycles, interval %0d", ch, count, vt_cycle - start,
               interval);
      if (int'(count) < expected) vt_fail($sformatf("channel %0d issued %0d refreshes, at least %0d due", ch, count,
                                                    expected));
    end
    vt_finish();
  endtask

  // ==========================================================================
  // Maintenance monitor
  // ==========================================================================
  // Sampled at the falling edge, where the slot already shows the command of
  // the next rising edge and the device models still hold the state before it.
  bit     vt_mt_on;
  int     vt_mt_pd_idle;
  int     vt_mt_sr_idle;
  bit     vt_mt_no_entry     [2];
  bit     vt_mt_no_sr        [2];
  longint vt_mt_last_traffic [2];
  int     vt_mt_ops          [2][32];
  longint vt_mt_last_op      [2][32];
  int     vt_mt_debt_max     [2];
  int     vt_mt_debt_min     [2];
  int     vt_mt_sre_debt     [2];
  longint vt_mt_pd_gap       [2];
  longint vt_mt_sr_gap       [2];
  longint vt_mt_zq_last      [2];
  longint vt_mt_zq_gap       [2];
  bit     vt_mt_zq_open      [2];
  bit     vt_mt_zq_busy      [2];
  int     vt_mt_zq_traffic   [2];
  int     vt_mt_upd_acks     [2];
  int     vt_mt_train_starts [2];
  bit     vt_mt_upd_q        [2];
  bit     vt_mt_train_q      [2];
  longint vt_mt_mark;
  longint vt_mt_srx_after    [2];
  longint vt_mt_zqs_after    [2];
  longint vt_mt_pullin_t     [2][$];

  // Refresh debt against the due times of the device model. The model counts
  // a refresh as due one tick late, so the tick in progress is added here.
  function automatic int vt_mt_debt(int ch);
    mdc_dev_model d = vt_dev(ch);
    longint       due = d.ref_due + ((longint'($time) >= d.next_due_t) ? 1 : 0);
    return int'(due - d.ref_issued);
  endfunction

  function automatic void vt_mt_clear_debt();
    for (int ch = 0; ch < 2; ch++) begin
      vt_mt_debt_max[ch] = -1000;
      vt_mt_debt_min[ch] = 1000;
    end
  endfunction

  function automatic void vt_mt_reset();
    for (int ch = 0; ch < 2; ch++) begin
      vt_mt_no_entry[ch]     = 1'b0;
      vt_mt_no_sr[ch]        = 1'b0;
      vt_mt_last_traffic[ch] = vt_cycle;
      for (int op = 0; op < 32; op++) begin
        vt_mt_ops[ch][op]     = 0;
        vt_mt_last_op[ch][op] = -1;
      end
      vt_mt_sre_debt[ch]     = -1000;
      vt_mt_pd_gap[ch]       = 64'sh7FFF_FFFF;
      vt_mt_sr_gap[ch]       = 64'sh7FFF_FFFF;
      vt_mt_zq_last[ch]      = vt_cycle;
      vt_mt_zq_gap[ch]       = 0;
      vt_mt_zq_open[ch]      = 1'b0;
      vt_mt_zq_busy[ch]      = 1'b0;
      vt_mt_zq_traffic[ch]   = 0;
      vt_mt_upd_acks[ch]     = 0;
      vt_mt_train_starts[ch] = 0;
      vt_mt_srx_after[ch]    = -1;
      vt_mt_pullin_t[ch].delete();
      vt_mt_zqs_after[ch]    = -1;
    end
    vt_mt_mark = vt_cycle;
    vt_mt_clear_debt();
  endfunction

  function automatic void vt_mt_command(int ch, bit [4:0] op);
    longint gap = vt_cycle - vt_mt_last_traffic[ch];
    int     debt;
    vt_mt_ops[ch][op]++;
    vt_mt_last_op[ch][op] = vt_cycle;
    // A refresh issued with no debt is pulled in.
    if ((op == MDC_OP_REFAB || op == MDC_OP_REFPB) && vt_dev(ch).ref_check_en && vt_mt_debt(ch) <= 0)
      vt_mt_pullin_t[ch].push_back(vt_cycle);
    case (op)
      MDC_OP_ACT, MDC_OP_RD, MDC_OP_WR, MDC_OP_MWR, MDC_OP_PRE: begin
        vt_mt_last_traffic[ch] = vt_cycle;
        if (vt_mt_zq_open[ch]) vt_mt_zq_busy[ch] = 1'b1;
      end
      MDC_OP_PDE: begin
        if (gap < vt_mt_pd_gap[ch]) vt_mt_pd_gap[ch] = gap;
        if (gap < longint'(vt_mt_pd_idle))
          vt_fail($sformatf("channel %0d PDE at cycle %0d, %0d cycles after traffic, PD_IDLE %0d", ch, vt_cycle, gap,
                            vt_mt_pd_idle));
        if (vt_mt_no_entry[ch]) vt_fail($sformatf("channel %0d PDE at cycle %0d where no entry is allowed", ch, vt_cycle));
      end
      MDC_OP_SRE: begin
        if (gap < vt_mt_sr_gap[ch]) vt_mt_sr_gap[ch] = gap;
        if (gap < longint'(vt_mt_sr_idle))
          vt_fail($sformatf("channel %0d SRE at cycle %0d, %0d cycles after traffic, SR_IDLE %0d", ch, vt_cycle, gap,
                            vt_mt_sr_idle));
        if (vt_mt_no_entry[ch] || vt_mt_no_sr[ch])
          vt_fail($sformatf("channel %0d SRE at cycle %0d where self-refresh is not allowed", ch, vt_cycle));
        if (vt_dev(ch).ref_check_en) begin
          debt = vt_mt_debt(ch);
          if (debt > vt_mt_sre_debt[ch]) vt_mt_sre_debt[ch] = debt;
          if (debt > 0) vt_fail($sformatf("channel %0d SRE at cycle %0d with a refresh debt of %0d", ch, vt_cycle, debt));
        end
      end
      MDC_OP_SRX: if (vt_mt_srx_after[ch] < 0 && vt_cycle > vt_mt_mark) vt_mt_srx_after[ch] = vt_cycle;
      MDC_OP_ZQS: begin
        if (vt_mt_zq_open[ch]) vt_fail($sformatf("channel %0d ZQS at cycle %0d before the ZQL of the last one", ch, vt_cycle));
        if (vt_cycle - vt_mt_zq_last[ch] > vt_mt_zq_gap[ch]) vt_mt_zq_gap[ch] = vt_cycle - vt_mt_zq_last[ch];
        if (vt_mt_srx_after[ch] >= 0 && vt_mt_zqs_after[ch] < 0) vt_mt_zqs_after[ch] = vt_cycle;
        vt_mt_zq_last[ch] = vt_cycle;
        vt_mt_zq_open[ch] = 1'b1;
        vt_mt_zq_busy[ch] = 1'b0;
      end
      MDC_OP_ZQL: begin
        if (!vt_mt_zq_open[ch]) vt_fail($sformatf("channel %0d ZQL at cycle %0d without a ZQS", ch, vt_cycle));
        if (vt_mt_zq_busy[ch]) vt_mt_zq_traffic[ch]++;
        vt_mt_zq_open[ch] = 1'b0;
      end
      default: ;
    endcase
  endfunction

  function automatic void vt_mt_sample();
    for (int ch = 0; ch < 2; ch++) begin
      mdc_dev_model d = vt_dev(ch);
      if (d.ref_check_en && d.power_state != mdc_dev_model::PS_SELF_REFRESH) begin
        int debt = vt_mt_debt(ch);
        if (debt > vt_mt_debt_max[ch]) vt_mt_debt_max[ch] = debt;
        if (debt < vt_mt_debt_min[ch]) vt_mt_debt_min[ch] = debt;
      end
      if (phy_rd_valid[ch] || phy_wr_valid[ch]) vt_mt_last_traffic[ch] = vt_cycle;
      if (phy_upd_ack[ch] && !vt_mt_upd_q[ch]) vt_mt_upd_acks[ch]++;
      if (phy_train_start[ch] && !vt_mt_train_q[ch]) vt_mt_train_starts[ch]++;
      vt_mt_upd_q[ch]   = phy_upd_ack[ch];
      vt_mt_train_q[ch] = phy_train_start[ch];
      if (phy_cmd_valid[ch]) vt_mt_command(ch, phy_cmd_op[5*ch+:5]);
    end
  endfunction

  always @(negedge clk) if (vt_mt_on && rst_n) vt_mt_sample();

  // ==========================================================================
  // Maintenance helpers
  // ==========================================================================
  localparam bit [31:0] VT_MT_BASE = 32'h0E00_0000;
  localparam bit [31:0] VT_MT_PWR1_FREE = 32'hFFFF_FFFF;
  localparam bit [31:0] VT_MT_CAL_RESET = 32'h0100_0400;
  localparam bit [31:0] VT_MT_REF1_RESET = 32'h0006_0010;
  // A chunk waits from the fifth cycle after its AR handshake (section 7.7),
  // and no pull-in goes out later than four cycles after that (section 12.2).
  localparam int        VT_MT_PULLIN_BOUND = 5 + 4;

  function automatic bit [31:0] vt_mt_bit(int n);
    return 32'd1 << n;
  endfunction

  // Registers first, then the enables, so that every feature starts from its
  // programmed values
  task automatic vt_mt_start(bit [31:0] ctrl_on, bit [31:0] pwr0, bit [31:0] pwr1, bit [31:0] cal0, bit [31:0] cal1,
                             bit [31:0] ref1);
    vt_reg_wr(REG_PWR0, pwr0);
    vt_reg_wr(REG_PWR1, pwr1);
    vt_reg_wr(REG_CAL0, cal0);
    vt_reg_wr(REG_CAL1, cal1);
    vt_reg_wr(REG_REF1, ref1);
    vt_mt_pd_idle = int'(pwr0[15:0]);
    vt_mt_sr_idle = int'(pwr0[31:16]);
    for (int ch = 0; ch < 2; ch++) begin
      vt_dev(ch).mr4_en   = ref1[19];
      vt_dev(ch).ref_rate = 32'h1112_4888;
      if (vt_cfg.ctrl[CTRL_REF_EN])
        vt_dev(ch).start_refresh_check($time, vt_cfg.ctrl[CTRL_REF_PB], int'(vt_cfg.ref0[3:0]), int'(vt_cfg.ref0[7:4]));
    end
    vt_mt_reset();
    vt_mt_on = 1'b1;
    vt_reg_wr(REG_CTRL, vt_cfg.ctrl | vt_mt_bit(CTRL_SKIP_INIT) | ctrl_on);
  endtask

  function automatic int vt_mt_tick();
    return (vt_ts[0].tick == 0) ? 1 : int'(vt_ts[0].tick);
  endfunction

  function automatic void vt_mt_burst(int per_port, int span);
    for (int i = 0; i < per_port; i++)
      for (int p = 0; p < MDC_NUM_PORTS; p++) void'(vt_random_txn(p, pct_hit(40), VT_MT_BASE, span, 15, 8));
  endfunction

  function automatic void vt_mt_top_up(int depth, int span);
    for (int p = 0; p < MDC_NUM_PORTS; p++)
      while (get_agent(p).outstanding() < depth) void'(vt_random_txn(p, pct_hit(40), VT_MT_BASE, span, 15, 8));
  endfunction

  function automatic void vt_mt_random_maint(bit on);
    g_phy[0].u_phy.random_maint_en = on;
    g_phy[1].u_phy.random_maint_en = on;
  endfunction

  // PHY model counts: 0 updates, 1 trainings, 2 random updates, 3 random trainings
  function automatic int vt_mt_phy_count(int ch, int what);
    if (ch == 0)
      case (what)
        0: return g_phy[0].u_phy.updates;
        1: return g_phy[0].u_phy.trainings;
        2: return g_phy[0].u_phy.random_updates;
        default: return g_phy[0].u_phy.random_trainings;
      endcase
    case (what)
      0: return g_phy[1].u_phy.updates;
      1: return g_phy[1].u_phy.trainings;
      2: return g_phy[1].u_phy.random_updates;
      default: return g_phy[1].u_phy.random_trainings;
    endcase
  endfunction

  function automatic int vt_mt_count(int ch, bit [4:0] op);
    return vt_mt_ops[ch][op];
  endfunction

  function automatic void vt_mt_report(string what);
    for (int ch = 0; ch < 2; ch++)
      $display("RESULT %s channel %0d: PDE %0d PDX %0d SRE %0d SRX %0d REF %0d ZQS %0d ZQL %0d MRR %0d", what, ch,
               vt_mt_ops[ch][MDC_OP_PDE], vt_mt_ops[ch][MDC_OP_PDX], vt_mt_ops[ch][MDC_OP_SRE],
               vt_mt_ops[ch][MDC_OP_SRX], vt_mt_ops[ch][MDC_OP_REFAB] + vt_mt_ops[ch][MDC_OP_REFPB],
               vt_mt_ops[ch][MDC_OP_ZQS], vt_mt_ops[ch][MDC_OP_ZQL], vt_mt_ops[ch][MDC_OP_MRR]);
  endfunction

  // One-chunk read of port 2 on each channel, timed from AR to the last R beat
  task automatic vt_mt_probe(string what, int level);
    mdc_axi_txn r     [2];
    string      state [2];
    for (int ch = 0; ch < 2; ch++) begin
      mdc_dev_model d = vt_dev(ch);
      state[ch] = (d.power_state == mdc_dev_model::PS_SELF_REFRESH) ? "self-refresh" :
                  (d.power_state == mdc_dev_model::PS_POWER_DOWN) ? "power-down" : "active";
      r[ch] = get_agent(2).read(6'(40 + ch), VT_MT_BASE + 32'h0040_0000 + 32'(128 * ch) + 32'(1024 * $urandom_range(511)), 1);
    end
    for (int ch = 0; ch < 2; ch++) vt_wait_txn(r[ch], 20000);
    for (int ch = 0; ch < 2; ch++)
      $display("RESULT %s urgency %0d channel %0d from %s: read latency %0d cycles", what, level, ch, state[ch],
               r[ch].t_resp - r[ch].t_addr);
  endtask

  // One-chunk read of port 0 on a channel, which leaves any power state
  task automatic vt_mt_touch(int ch);
    mdc_axi_txn r = get_agent(0).read(6'(50), VT_MT_BASE + 32'h0060_0000 + 32'(128 * ch) + 32'(1024 * $urandom_range(511)), 1);
    vt_wait_txn(r, 20000);
  endtask

  // ==========================================================================
  // Power states under bursty traffic
  // ==========================================================================
  task automatic vt_test_pwr_idle();
    bit [31:0] pwr0 = {16'd1200, 16'd64};
    int        rd_before;
    int        pde_other;
    vt_cfg.ctrl = vt_mt_bit(CTRL_REF_EN);
    vt_bring_up();
    vt_mt_start(vt_mt_bit(CTRL_PD_EN) | vt_mt_bit(CTRL_SR_EN), pwr0, VT_MT_PWR1_FREE, VT_MT_CAL_RESET, VT_MT_CAL_RESET,
                VT_MT_REF1_RESET);
    for (int b = 0; b < 24; b++) begin
      int gap;
      vt_mt_burst(1 + int'($urandom_range(7)), 65536);
      if (pct_hit(50)) vt_wait_idle(100000, "burst");
      else vt_cycles(int'($urandom_range(300, 20)));
      case (b % 4)
        0:       gap = int'($urandom_range(60, 5));
        1:       gap = int'($urandom_range(900, 100));
        2:       gap = int'($urandom_range(4000, 1500));
        default: gap = int'($urandom_range(3000, 5));
      endcase
      vt_cycles(gap);
    end
    vt_wait_idle(100000, "bursty traffic");

    // Reads held at the port side by R backpressure on port 3, all on
    // channel 0, must keep that channel out of the power states.
    vt_knobs(3, 0, 0, 100);
    rd_before = vt_mt_count(0, MDC_OP_RD);
    for (int i = 0; i < 8; i++) void'(get_agent(3).read(6'(i), VT_MT_BASE + 32'h0010_0000 + 32'(256 * i), 15));
    vt_cycles(600);
    rd_before = vt_mt_count(0, MDC_OP_RD) - rd_before;
    pde_other = vt_mt_count(1, MDC_OP_PDE);
    vt_mt_touch(0);
    vt_mt_no_entry[0] = 1'b1;
    vt_cycles(3 * vt_mt_sr_idle);
    vt_mt_no_entry[0] = 1'b0;
    $display("RESULT pwr_idle: %0d chunks held at port 3 for channel 0, %0d RD issued before the hold window",
             32 - rd_before, rd_before);
    if (get_agent(3).rd_out.size() == 0 || rd_before >= 32)
      vt_fail("no chunk of port 3 was held at the port side in the hold window");
    if (vt_mt_count(1, MDC_OP_PDE) == pde_other && vt_dev(1).power_state == mdc_dev_model::PS_ACTIVE)
      vt_fail("channel 1 stayed active in the hold window");
    vt_knobs(3, 0, 100, 100);
    vt_wait_idle(100000, "held reads");

    vt_mt_burst(2, 65536);
    vt_wait_idle(100000, "last burst");
    vt_mt_report("pwr_idle");
    for (int ch = 0; ch < 2; ch++) begin
      int pde = vt_mt_count(ch, MDC_OP_PDE);
      int sre = vt_mt_count(ch, MDC_OP_SRE);
      $display("RESULT pwr_idle channel %0d: shortest idle before PDE %0d cycles (PD_IDLE %0d), before SRE %0d (SR_IDLE %0d), highest debt at SRE %0d",
               ch, vt_mt_pd_gap[ch], vt_mt_pd_idle, vt_mt_sr_gap[ch], vt_mt_sr_idle, vt_mt_sre_debt[ch]);
      if (pde == 0) vt_fail($sformatf("channel %0d never entered power-down", ch));
      if (sre == 0) vt_fail($sformatf("channel %0d never entered self-refresh", ch));
      if (pde - vt_mt_count(ch, MDC_OP_PDX) > 1 || pde < vt_mt_count(ch, MDC_OP_PDX))
        vt_fail($sformatf("channel %0d PDE and PDX counts do not pair", ch));
      if (sre - vt_mt_count(ch, MDC_OP_SRX) > 1 || sre < vt_mt_count(ch, MDC_OP_SRX))
        vt_fail($sformatf("channel %0d SRE and SRX counts do not pair", ch));
    end
    vt_finish();
  endtask

  // ==========================================================================
  // Wake latency allowed at every urgency level
  // ==========================================================================
  task automatic vt_mt_lat(int level, int lat);
    bit [31:0] pwr1 = VT_MT_PWR1_FREE;
    pwr1[8*level+:8] = 8'(lat);
    vt_reg_wr(REG_PWR1, pwr1);
  endtask

  task automatic vt_test_pwr_wake_urgent();
    mdc_timing_set s = vt_ts[0];
    int            wake_pd = int'(s.tcke + s.txp);
    int            wake_sr = int'(s.tsr + s.txsr);
    int            lat_pd = (wake_pd + 15) / 16;
    int            pde    [2];
    int            sre    [2];
    int            rd_before;
    vt_cfg.ctrl = vt_mt_bit(CTRL_REF_EN);
    vt_bring_up();
    vt_mt_start(vt_mt_bit(CTRL_PD_EN) | vt_mt_bit(CTRL_SR_EN), {16'd1200, 16'd64}, VT_MT_PWR1_FREE, VT_MT_CAL_RESET,
                VT_MT_CAL_RESET, VT_MT_REF1_RESET);
    $display("NOTE wake latency %0d cycles for power-down, %0d for self-refresh, LAT %0d allows power-down only",
             wake_pd, wake_sr, lat_pd);
    if (16 * lat_pd >= wake_sr) vt_fail("the timing set leaves no PWR1 value between the two wake latencies");

    for (int u = 0; u < 4; u++) begin
      axi2_urgency = 2'(u);
      vt_mt_burst(4, 16384);
      vt_wait_idle(100000, "traffic");

      // Power-down only
      vt_mt_lat(u, lat_pd);
      for (int ch = 0; ch < 2; ch++) begin
        pde[ch] = vt_mt_count(ch, MDC_OP_PDE);
        vt_mt_no_sr[ch] = 1'b1;
      end
      vt_cycles(2 * vt_mt_sr_idle);
      for (int ch = 0; ch < 2; ch++)
        if (vt_mt_count(ch, MDC_OP_PDE) == pde[ch])
          vt_fail($sformatf("urgency %0d, LAT %0d: channel %0d never entered power-down", u, lat_pd, ch));
      vt_mt_probe("pwr_wake_urgent power-down only", u);

      // No power state
      vt_mt_lat(u, 0);
      vt_cycles(4);
      vt_mt_no_entry = '{1'b1, 1'b1};
      vt_mt_probe("pwr_wake_urgent no power state", u);
      vt_cycles(2 * vt_mt_sr_idle);
      vt_mt_no_entry = '{1'b0, 1'b0};
      vt_mt_no_sr    = '{1'b0, 1'b0};

      // Self-refresh allowed
      vt_mt_lat(u, 8'hFF);
      for (int ch = 0; ch < 2; ch++) sre[ch] = vt_mt_count(ch, MDC_OP_SRE);
      vt_cycles(3 * vt_mt_sr_idle);
      for (int ch = 0; ch < 2; ch++)
        if (vt_mt_count(ch, MDC_OP_SRE) == sre[ch])
          vt_fail($sformatf("urgency %0d, no limit: channel %0d never entered self-refresh", u, ch));
      vt_mt_probe("pwr_wake_urgent self-refresh", u);
    end

    // Urgent display reads held at port 2 for channel 1 keep both channels
    // out of the power states, and stop doing so once they are not urgent.
    axi2_urgency = 2'd3;
    rd_before = vt_mt_count(1, MDC_OP_RD);
    vt_knobs(2, 0, 0, 100);
    for (int i = 0; i < 24; i++) void'(get_agent(2).read(6'(i), VT_MT_BASE + 32'h0050_0080 + 32'(256 * i), 7));
    vt_cycles(800);
    vt_mt_touch(0);
    vt_mt_no_entry = '{1'b1, 1'b1};
    vt_cycles(3 * vt_mt_sr_idle);
    if (get_agent(2).rd_out.size() == 0 || vt_mt_count(1, MDC_OP_RD) - rd_before >= 96)
      vt_fail("no chunk of port 2 was held at the port side in the hold window");
    $display("RESULT pwr_wake_urgent: %0d of 96 chunks read on channel 1 while port 2 was held",
             vt_mt_count(1, MDC_OP_RD) - rd_before);
    axi2_urgency = 2'd1;
    vt_mt_no_entry[0] = 1'b0;
    pde[0] = vt_mt_count(0, MDC_OP_PDE);
    vt_cycles(2 * vt_mt_sr_idle);
    if (vt_mt_count(0, MDC_OP_PDE) == pde[0] && vt_dev(0).power_state == mdc_dev_model::PS_ACTIVE)
      vt_fail("channel 0 stayed out of power-down after the held reads stopped being urgent");
    vt_mt_no_entry[1] = 1'b0;
    vt_knobs(2, 0, 100, 100);
    vt_wait_idle(100000, "held display reads");
    axi2_urgency = 2'd0;
    vt_mt_report("pwr_wake_urgent");
    vt_finish();
  endtask

  // ==========================================================================
  // Refreshes and ZQ owed across a self-refresh
  // ==========================================================================
  task automatic vt_test_pwr_sr_owed();
    mdc_timing_set s = vt_ts[0];
    int            tick = vt_mt_tick();
    int            zq_period = 200;
    int            zq_limit = 20;
    int            srx    [2];
    bit [31:0]     status;
    longint        bound;
    int            n;
    vt_cfg.ctrl = vt_mt_bit(CTRL_REF_EN);
    vt_bring_up();
    vt_mt_start(vt_mt_bit(CTRL_PD_EN) | vt_mt_bit(CTRL_SR_EN) | vt_mt_bit(CTRL_ZQ_EN), {16'd1000, 16'd64},
                VT_MT_PWR1_FREE, {16'(zq_limit), 16'(zq_period)}, VT_MT_CAL_RESET, VT_MT_REF1_RESET);
    vt_mt_burst(6, 65536);
    vt_wait_idle(100000, "traffic");
    for (n = 0; n < 20000; n++) begin
      if (vt_dev(0).power_state == mdc_dev_model::PS_SELF_REFRESH &&
          vt_dev(1).power_state == mdc_dev_model::PS_SELF_REFRESH)
        break;
      @(posedge clk);
    end
    if (n == 20000) begin
      vt_fail("the channels did not both reach self-refresh");
      vt_finish();
    end

    // Several ZQ periods and refresh intervals pass in self-refresh
    for (int ch = 0; ch < 2; ch++) srx[ch] = vt_mt_count(ch, MDC_OP_SRX);
    vt_cycles(int'((zq_period + zq_limit) * tick * 4));
    vt_reg_rd(REG_STATUS, status);
    $display("RESULT pwr_sr_owed: STATUS.PSTATE %0d and %0d after %0d cycles idle", status[STATUS_PSTATE_LSB+:2],
             status[STATUS_PSTATE_LSB+2+:2], (zq_period + zq_limit) * tick * 4);
    for (int ch = 0; ch < 2; ch++) begin
      if (vt_mt_count(ch, MDC_OP_SRX) != srx[ch])
        vt_fail($sformatf("channel %0d left self-refresh with no traffic", ch));
      if (status[STATUS_PSTATE_LSB+2*ch+:2] != 2'd2)
        vt_fail($sformatf("STATUS.PSTATE of channel %0d is %0d in self-refresh", ch, status[STATUS_PSTATE_LSB+2*ch+:2]));
    end

    // The ZQ calibration that fell due in self-refresh runs after the exit
    vt_mt_mark = vt_cycle;
    vt_mt_srx_after = '{-1, -1};
    vt_mt_zqs_after = '{-1, -1};
    vt_mt_burst(4, 65536);
    vt_wait_idle(100000, "wake traffic");
    bound = longint'(s.txsr) + longint'((zq_limit + 1) * tick) + longint'(s.trfcab);
    vt_cycles(int'(bound));
    for (int ch = 0; ch < 2; ch++) begin
      $display("RESULT pwr_sr_owed channel %0d: SRX at cycle %0d, first ZQS %0d cycles later (bound %0d), debt at SRE %0d",
               ch, vt_mt_srx_after[ch], vt_mt_zqs_after[ch] - vt_mt_srx_after[ch], bound, vt_mt_sre_debt[ch]);
      if (vt_mt_srx_after[ch] < 0) vt_fail($sformatf("channel %0d never left self-refresh", ch));
      else if (vt_mt_zqs_after[ch] < 0 || vt_mt_zqs_after[ch] - vt_mt_srx_after[ch] > bound)
        vt_fail($sformatf("channel %0d did not run the owed ZQ calibration within %0d cycles of SRX", ch, bound));
    end
    vt_cycles(4 * int'(s.refiab) * tick);
    vt_mt_burst(2, 65536);
    vt_wait_idle(100000, "last traffic");
    vt_mt_report("pwr_sr_owed");
    vt_finish();
  endtask

  // ==========================================================================
  // Periodic ZQ calibration under traffic
  // ==========================================================================
  // With MR4 polling on, the refresh engine's MRR meets ZQ calibration as
  // well as its refreshes.
  task automatic vt_test_cal_zq(bit mr4 = 1'b0);
    mdc_timing_set s = vt_ts[0];
    int            tick = vt_mt_tick();
    int            period = 40;
    int            limit = 10;
    longint        start;
    longint        bound;
    longint        run = 30000;
    vt_cfg.ctrl = vt_mt_bit(CTRL_REF_EN);
    vt_bring_up();
    vt_mt_start(vt_mt_bit(CTRL_ZQ_EN), {16'd4096, 16'd64}, VT_MT_PWR1_FREE, {16'(limit), 16'(period)}, VT_MT_CAL_RESET,
                mr4 ? (VT_MT_REF1_RESET | (32'd1 << REF_MR4_EN)) : VT_MT_REF1_RESET);
    start = vt_cycle;
    while (vt_cycle < start + run) begin
      if (pct_hit(15)) vt_cycles(int'($urandom_range(2000, 200)));
      else begin
        vt_mt_top_up(6, 65536);
        vt_cycles(100);
      end
    end
    vt_wait_idle(100000, "traffic");
    vt_cycles(int'(s.tzqcal + s.tzqlat) + 100);

    // Due PERIOD ticks after the last one and forced LIMIT ticks later. The
    // allowance covers closing the banks and one refresh at its deadline.
    bound = longint'((period + limit + 1) * tick) + longint'(s.tzqcal + s.tzqlat) +
            longint'(s.trfcab + s.tras + s.twtp + s.trpab);
    vt_mt_report("cal_zq");
    for (int ch = 0; ch < 2; ch++) begin
      longint runs = (vt_cycle - start) / bound;
      if (vt_cycle - vt_mt_zq_last[ch] > vt_mt_zq_gap[ch]) vt_mt_zq_gap[ch] = vt_cycle - vt_mt_zq_last[ch];
      $display("RESULT cal_zq channel %0d: %0d ZQS in %0d cycles, longest gap %0d cycles (bound %0d), %0d with traffic between ZQS and ZQL",
               ch, vt_mt_count(ch, MDC_OP_ZQS), vt_cycle - start, vt_mt_zq_gap[ch], bound, vt_mt_zq_traffic[ch]);
      if (vt_mt_zq_gap[ch] > bound) vt_fail($sformatf("channel %0d went %0d cycles without ZQ calibration", ch,
                                                      vt_mt_zq_gap[ch]));
      if (longint'(vt_mt_count(ch, MDC_OP_ZQS)) < runs) vt_fail($sformatf("channel %0d ran too few calibrations", ch));
      if (vt_mt_count(ch, MDC_OP_ZQS) != vt_mt_count(ch, MDC_OP_ZQL) + int'(vt_mt_zq_open[ch]))
        vt_fail($sformatf("channel %0d ZQS and ZQL counts do not pair", ch));
      if (vt_mt_zq_traffic[ch] == 0) vt_fail($sformatf("channel %0d never carried traffic between ZQS and ZQL", ch));
    end
    vt_finish();
  endtask

  // ==========================================================================
  // Retraining and PHY updates at random times under traffic
  // ==========================================================================
  task automatic vt_test_cal_train_update();
    bit [31:0] status;
    bit [31:0] irq_bits;
    vt_cfg.ctrl = vt_mt_bit(CTRL_REF_EN);
    vt_bring_up();
    vt_mt_start(vt_mt_bit(CTRL_ZQ_EN) | vt_mt_bit(CTRL_TRAIN_EN) | vt_mt_bit(CTRL_PD_EN), {16'd1200, 16'd64},
                VT_MT_PWR1_FREE, {16'd10, 16'd40}, {16'd20, 16'd100}, VT_MT_REF1_RESET);
    vt_reg_wr(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    vt_mt_random_maint(1'b1);
    for (int b = 0; b < 40; b++) begin
      vt_mt_burst(2 + int'($urandom_range(8)), 32768);
      if (pct_hit(30)) vt_wait_idle(100000, "burst");
      vt_cycles(int'($urandom_range(1500, 10)));
    end
    vt_mt_random_maint(1'b0);
    vt_wait_idle(200000, "traffic");
    vt_cycles(2000);
    for (int p = 0; p < MDC_NUM_PORTS; p++) vt_read_back(p, VT_MT_BASE, 32768);
    vt_wait_idle(200000, "read back");
    // A periodic retraining may fall due in the idle time after the traffic
    // (section 16), so a busy channel is given a bounded time to finish it.
    vt_reg_rd(REG_STATUS, status);
    for (int poll = 0; poll < 200 && (status[STATUS_TRAIN_BUSY_LSB+:2] != 2'b00); poll++) begin
      vt_cycles(100);
      vt_reg_rd(REG_STATUS, status);
    end
    vt_reg_rd(REG_IRQ_STATUS, irq_bits);
    vt_mt_report("cal_train_update");
    for (int ch = 0; ch < 2; ch++) begin
      $display("RESULT cal_train_update channel %0d: %0d updates requested (%0d at random), %0d acknowledged, %0d retrainings (%0d requested by the PHY at random)",
               ch, vt_mt_phy_count(ch, 0), vt_mt_phy_count(ch, 2), vt_mt_upd_acks[ch], vt_mt_phy_count(ch, 1),
               vt_mt_phy_count(ch, 3));
      if (vt_mt_phy_count(ch, 2) == 0 || vt_mt_phy_count(ch, 3) == 0)
        vt_fail($sformatf("channel %0d: the PHY model injected no update or no retraining", ch));
      if (vt_mt_upd_acks[ch] != vt_mt_phy_count(ch, 0))
        vt_fail($sformatf("channel %0d acknowledged %0d of %0d updates", ch, vt_mt_upd_acks[ch], vt_mt_phy_count(ch, 0)));
      if (vt_mt_phy_count(ch, 1) < vt_mt_phy_count(ch, 3))
        vt_fail($sformatf("channel %0d ran fewer retrainings than were requested", ch));
      if (status[STATUS_TRAIN_BUSY_LSB+ch]) vt_fail($sformatf("STATUS.TRAIN_BUSY[%0d] set at the end", ch));
    end
    if (!irq_bits[IRQ_TRAIN_DONE]) vt_fail("IRQ_STATUS.TRAIN_DONE not set");
    vt_finish();
  endtask

  // ==========================================================================
  // Refresh rate that follows the device temperature
  // ==========================================================================
  // Cycles after the AR handshake of a read for a channel within which that
  // channel stops pulling in refreshes (section 12.2)
  function automatic int vt_mt_pullin_bound();
    return VT_MT_PULLIN_BOUND;
  endfunction

  // Once both channels have pulled in one refresh, one read per channel
  // arrives. No refresh may be pulled in later than the bound after it and
  // up to its first data beat. Later pull-ins are legal again once the
  // channel has been idle for REF0.IDLE cycles, so they are not counted.
  // The reads are timed from a pull-in at the limit, which shows when the
  // block counts its dues, so that they arrive about twelve cycles before
  // the next due. A pull-in for that due would then go out after the bound.
  task automatic vt_mt_pullin_stop(int code, int interval, ref int worst);
    mdc_addr_map map = get_ref().map;
    mdc_axi_txn  r [2];
    int          n;
    for (n = 0; n < 40000 && !(vt_mt_debt(0) < 0 && vt_mt_debt(1) < 0); n++) @(negedge clk);
    if (!(vt_mt_debt(0) < 0 && vt_mt_debt(1) < 0)) begin
      vt_fail($sformatf("code %0d: no refresh pulled in on both channels in idle time", code));
      return;
    end
    // A pull-in more than half an interval after the one before was set off
    // by a due.
    vt_mt_pullin_t[0].delete();
    vt_mt_pullin_t[0].push_back(vt_cycle);
    for (n = 0; n < 4 * interval; n++) begin
      @(negedge clk);
      if (vt_mt_pullin_t[0].size() >= 2 && vt_mt_pullin_t[0][$] - vt_mt_pullin_t[0][$-1] > longint'(interval / 2)) break;
    end
    if (n == 4 * interval) begin
      vt_fail($sformatf("code %0d: no pull-in set off by a due within %0d cycles", code, 4 * interval));
      return;
    end
    while (vt_cycle < vt_mt_pullin_t[0][$] + longint'(interval) - 12) @(negedge clk);
    for (int ch = 0; ch < 2; ch++) vt_mt_pullin_t[ch].delete();
    for (int ch = 0; ch < 2; ch++)
      r[ch] = get_agent(0).read(6'(60 + ch), 32'(map.encode(ch, 4'($urandom_range(15)), 16'($urandom_range(4000, 100)),
                                                           6'($urandom_range(63)))), 1);
    for (int ch = 0; ch < 2; ch++) vt_wait_txn(r[ch], 20000);
    vt_cycles(vt_mt_pullin_bound() + 200);
    for (int ch = 0; ch < 2; ch++) begin
      longint late = -1;
      foreach (vt_mt_pullin_t[ch][k])
        if (vt_mt_pullin_t[ch][k] <= r[ch].t_first) late = vt_mt_pullin_t[ch][k] - r[ch].t_addr;
      $display("RESULT ref_temp code %0d channel %0d: read arrived at cycle %0d with debt %0d, last pulled-in refresh %0d cycles after it (bound %0d)",
               code, ch, r[ch].t_addr, vt_mt_debt(ch), late, vt_mt_pullin_bound());
      if (late > longint'(worst)) worst = int'(late);
      if (late > longint'(vt_mt_pullin_bound()))
        vt_fail($sformatf("code %0d channel %0d: refresh pulled in %0d cycles after a read arrived, bound %0d (section 12.2)",
                          code, ch, late, vt_mt_pullin_bound()));
    end
  endtask

  task automatic vt_test_ref_temp();
    int        tick;
    int        postpone = 3;
    int        pullin = 2;
    bit [31:0] rate = 32'h1112_4888;
    bit [31:0] temp;
    bit [31:0] irq_bits;
    int        pullin_late = -1000000;
    // A short interval and tRFCab keep all eight rate steps within one run.
    vt_ts[0].refiab = 24;
    vt_ts[0].trfcab = 60;
    // REF_EN is set only once the model counts, so that no refresh is pulled
    // in during the register writes before its check starts (section 12.6).
    vt_cfg.ctrl = '0;
    vt_cfg.ref0 = {16'd0, 8'd32, 4'(pullin), 4'(postpone)};
    tick = vt_mt_tick();
    vt_bring_up();
    vt_cfg.ctrl = vt_mt_bit(CTRL_REF_EN);
    vt_mt_start('0, {16'd4096, 16'd64}, VT_MT_PWR1_FREE, VT_MT_CAL_RESET, VT_MT_CAL_RESET,
                vt_mt_bit(19) | (32'd6 << 16) | 32'd4);
    vt_reg_wr(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    for (int code = 0; code < 8; code++) begin
      int     e = (rate[4*code+:4] == 0) ? 1 : int'(rate[4*code+:4]);
      int     interval = ((int'(vt_ts[0].refiab) * e) / 4) * tick;
      int     refs     [2];
      longint start;
      longint due;
      int     n;
      for (int ch = 0; ch < 2; ch++) vt_dev(ch).set_temperature(3'(code));
      for (n = 0; n < 4000; n++) begin
        vt_reg_rd(REG_TEMP_STATUS, temp);
        if (temp[2:0] == 3'(code) && temp[5:3] == 3'(code)) break;
        vt_mt_top_up(4, 65536);
      end
      if (n == 4000) vt_fail($sformatf("TEMP_STATUS %02h never showed code %0d", temp[5:0], code));
      vt_cycles(interval);
      vt_mt_clear_debt();
      for (int ch = 0; ch < 2; ch++) refs[ch] = vt_mt_count(ch, MDC_OP_REFAB);
      start = vt_cycle;

      // Postponement to its limit under saturating traffic
      while (vt_cycle < start + longint'((postpone + 2) * interval)) begin
        vt_mt_top_up(8, 65536);
        vt_cycles(40);
      end
      vt_wait_idle(200000, "traffic");
      vt_mt_pullin_stop(code, interval, pullin_late);
      vt_wait_idle(200000, "reads during pull-in");

      // Pull-in to its limit in idle time
      vt_cycles((pullin + 2) * interval);
      due = (vt_cycle - start) / longint'(interval);
      for (int ch = 0; ch < 2; ch++) begin
        int issued = vt_mt_count(ch, MDC_OP_REFAB) - refs[ch];
        $display("RESULT ref_temp code %0d channel %0d: interval %0d cycles, %0d refreshes for %0d due, debt from %0d to %0d (POSTPONE %0d, PULLIN %0d)",
                 code, ch, interval, issued, due, vt_mt_debt_min[ch], vt_mt_debt_max[ch], postpone, pullin);
        // The model starts counting a few cycles after the block, so its
        // debt can trail by one near a due time. That allowance applies to
        // the postponement limit and to a pull-in past its limit only.
        if (vt_mt_debt_max[ch] < postpone - 1)
          vt_fail($sformatf("code %0d channel %0d: debt reached only %0d under traffic", code, ch, vt_mt_debt_max[ch]));
        if (vt_mt_debt_min[ch] > -pullin)
          vt_fail($sformatf("code %0d channel %0d: pull-in reached only %0d", code, ch, -vt_mt_debt_min[ch]));
        if (vt_mt_debt_min[ch] < -pullin - 1)
          vt_fail($sformatf("code %0d channel %0d: %0d refreshes pulled in", code, ch, -vt_mt_debt_min[ch]));
        if (longint'(issued) > due + longint'(pullin + postpone + 2) || longint'(issued) + longint'(pullin + postpone + 2) < due)
          vt_fail($sformatf("code %0d channel %0d: %0d refreshes for %0d due", code, ch, issued, due));
      end
      vt_reg_rd(REG_IRQ_STATUS, irq_bits);
      if ((irq_bits[IRQ_TEMP_CH0] || irq_bits[IRQ_TEMP_CH1]) != (code >= 6))
        vt_fail($sformatf("code %0d: IRQ_STATUS.TEMP bits %0d%0d", code, irq_bits[IRQ_TEMP_CH1], irq_bits[IRQ_TEMP_CH0]));
      if (code == 6 && !(irq_bits[IRQ_TEMP_CH0] && irq_bits[IRQ_TEMP_CH1]))
        vt_fail("code 6 did not set IRQ_STATUS.TEMP of both channels");
    end
    vt_mt_report("ref_temp");
    $display("RESULT ref_temp: latest pulled-in refresh %0d cycles after a read arrived, bound %0d", pullin_late,
             vt_mt_pullin_bound());
    vt_finish();
  endtask

  // ==========================================================================
  // ZQ calibration due while a refresh is owed
  // ==========================================================================
  // ZQ falls due every few ticks, so it is due at nearly every cycle, while
  // bursts of traffic leave refreshes owed and idle gaps let them and ZQ
  // compete. The device model checks every rule (a ZQ command inside tRFCab
  // among them) and the channel checker holds an unforced ZQS behind a
  // refresh request. The test counts the ZQS commands issued while a refresh
  // was owed, and the idle cycles in which both were due.
  int vt_zr_period = 4;
  int vt_zr_exposed [2];

  always @(negedge clk)
    if (vt_mt_on && rst_n)
      for (int ch = 0; ch < 2; ch++)
        if (vt_dev(ch).ref_check_en && vt_mt_debt(ch) > 0 && !vt_mt_zq_open[ch] && vt_cycle - vt_mt_last_traffic[ch] > 8 &&
            vt_cycle - vt_mt_zq_last[ch] >= longint'(vt_zr_period * vt_mt_tick()))
          vt_zr_exposed[ch]++;

  task automatic vt_test_cal_zq_ref_owed();
    mdc_timing_set s = vt_ts[0];
    int            limit = 400;
    longint        start;
    longint        run = 60000;
    // REF_EN is set only by the write that starts the device model's check,
    // so that an idle pull-in right after initialization is counted by both.
    vt_cfg.ctrl = 32'd0;
    vt_cfg.ref0 = {16'd0, 8'd16, 4'd2, 4'd4};
    vt_bring_up();
    vt_cfg.ctrl = vt_mt_bit(CTRL_REF_EN);
    vt_mt_start(vt_mt_bit(CTRL_ZQ_EN), {16'd4096, 16'd4096}, VT_MT_PWR1_FREE, {16'(limit), 16'(vt_zr_period)},
                VT_MT_CAL_RESET, VT_MT_REF1_RESET);
    start = vt_cycle;
    while (vt_cycle < start + run) begin
      // Saturating traffic until refreshes are owed, then an idle gap
      longint burst_end = vt_cycle + longint'($urandom_range(6000, 2500));
      while (vt_cycle < burst_end) begin
        vt_mt_top_up(8, 65536);
        vt_cycles(40);
      end
      vt_wait_idle(100000, "burst");
      vt_cycles(int'($urandom_range(3000, 300)));
    end
    vt_wait_idle(100000, "traffic");
    vt_cycles(int'(s.tzqcal + s.tzqlat) + 100);
    vt_mt_report("cal_zq_ref_owed");
    for (int ch = 0; ch < 2; ch++) begin
      $display("RESULT cal_zq_ref_owed channel %0d: %0d ZQS, %0d idle cycles with ZQ due and a refresh owed, debt %0d to %0d",
               ch, vt_mt_count(ch, MDC_OP_ZQS), vt_zr_exposed[ch], vt_mt_debt_min[ch], vt_mt_debt_max[ch]);
      if (vt_zr_exposed[ch] == 0)
        vt_fail($sformatf("channel %0d: ZQ never fell due in idle time while a refresh was owed", ch));
      if (vt_mt_debt_max[ch] < 1) vt_fail($sformatf("channel %0d: no refresh was ever owed", ch));
      if (vt_mt_count(ch, MDC_OP_ZQS) < 4) vt_fail($sformatf("channel %0d ran too few calibrations", ch));
      if (vt_mt_count(ch, MDC_OP_ZQS) != vt_mt_count(ch, MDC_OP_ZQL) + int'(vt_mt_zq_open[ch]))
        vt_fail($sformatf("channel %0d ZQS and ZQL counts do not pair", ch));
    end
    vt_finish();
  endtask

  // ==========================================================================
  // Per-bank refresh pair choice
  // ==========================================================================
  // A REFPB refreshes a pair not yet refreshed in its round, and among those
  // the engine prefers one without queued work (section 12.3). Work per bank
  // is counted at the ports, from each AR or AW handshake to the column
  // command of the chunk on the PHY slot. A pair without any such chunk has
  // no queued work. A pair counts as busy only for a chunk that was accepted
  // VT_PB_SETTLE cycles or more before, by which time it has reached the
  // queue. The choice is made up to three cycles before the grant of the
  // first step of the refresh, a PRE or the REFPB itself, which the ports do
  // not show, so every cycle of a window before the REFPB long enough for
  // that PRE is looked at. A choice fails only when, in every cycle of the
  // window, its pair was busy while another pair of the round had no work.
  // A refresh that may have reached its deadline is free to take any pair,
  // so a REFPB issued with the debt at POSTPONE, counted one tick early, or
  // to a pair within one round of its deadline in the device model, is not
  // held to the rule.
  localparam int VT_PB_SETTLE = 16;

  bit         vt_pb_on;
  longint     vt_pb_accept  [2][16][$];
  bit [7:0]   vt_pb_busy    [2][$];
  bit [7:0]   vt_pb_free    [2][$];
  int         vt_pb_window;
  bit [7:0]   vt_pb_round   [2];
  int         vt_pb_refpb   [2];
  int         vt_pb_strict  [2];
  int         vt_pb_rounds  [2];

  function automatic void vt_pb_reset();
    mdc_timing_set s = vt_ts[0];
    vt_pb_window = VT_PB_SETTLE + int'(s.trppb + s.tpbr2pbr + s.tppd) + 8;
    for (int ch = 0; ch < 2; ch++) begin
      foreach (vt_pb_accept[ch][b]) vt_pb_accept[ch][b].delete();
      vt_pb_busy[ch].delete();
      vt_pb_free[ch].delete();
      vt_pb_round[ch]  = '0;
      vt_pb_refpb[ch]  = 0;
      vt_pb_strict[ch] = 0;
      vt_pb_rounds[ch] = 0;
    end
  endfunction

  function automatic void vt_pb_choice(int ch, int pair);
    bit [7:0] candidates = ~vt_pb_round[ch];
    bit       ok = 1'b0;
    bit       strict = 1'b1;
    bit       forced = vt_fw_debt_early(ch) >= int'(vt_cfg.ref0[3:0]) ||
                       vt_dev(ch).near_deadline(pair, $time) || vt_dev(ch).near_deadline(pair + 8, $time);
    vt_pb_refpb[ch]++;
    if (vt_pb_round[ch][pair])
      vt_fail($sformatf("channel %0d REFPB of pair %0d at cycle %0d: pair already refreshed in this round (round %b)", ch,
                        pair, vt_cycle, vt_pb_round[ch]));
    foreach (vt_pb_busy[ch][k]) begin
      bit [7:0] idle = vt_pb_free[ch][k] & candidates;
      if (!vt_pb_busy[ch][k][pair] || idle == '0) ok = 1'b1;
      if (idle == '0) strict = 1'b0;
    end
    if (vt_pb_busy[ch].size() == 0 || forced) ok = 1'b1;
    if (forced) strict = 1'b0;
    if (strict && vt_pb_busy[ch].size() > 0) vt_pb_strict[ch]++;
    if (!ok)
      vt_fail($sformatf("channel %0d REFPB of pair %0d at cycle %0d: the pair had queued work in each of the %0d cycles before it while pairs %b of the round had none (section 12.3)",
                        ch, pair, vt_cycle, vt_pb_busy[ch].size(), vt_pb_free[ch][$] & candidates));
    vt_pb_round[ch][pair] = 1'b1;
    if (vt_pb_round[ch] == 8'hFF) begin
      vt_pb_round[ch] = '0;
      vt_pb_rounds[ch]++;
    end
  endfunction

  // A chunk accepted on an AR or AW channel. The test sends single-chunk
  // bursts only, so each handshake is one chunk.
  function automatic void vt_pb_accepted(int port, bit [31:0] addr, bit [7:0] len, bit [2:0] size);
    mdc_addr_map map = get_ref().map;
    int          ch;
    bit [3:0]    bank;
    bit [15:0]   row;
    bit [5:0]    col;
    if ((addr % 32) + ((int'(len) + 1) << size) > 32)
      vt_fail($sformatf("port %0d burst at %08h spans more than one chunk, which the pair monitor does not count", port,
                        addr));
    if (map.decode(longint'(addr), ch, bank, row, col)) vt_pb_accept[ch][bank].push_back(vt_cycle);
  endfunction

  `define VT_PB_PORT(P) \
    begin \
      if (axi``P``_arvalid && axi``P``_arready) vt_pb_accepted(P, axi``P``_araddr, axi``P``_arlen, axi``P``_arsize); \
      if (axi``P``_awvalid && axi``P``_awready) vt_pb_accepted(P, axi``P``_awaddr, axi``P``_awlen, axi``P``_awsize); \
    end

  function automatic void vt_pb_sample();
    `VT_PB_PORT(0)
    `VT_PB_PORT(1)
    `VT_PB_PORT(2)
    `VT_PB_PORT(3)
    for (int ch = 0; ch < 2; ch++) begin
      bit [7:0] busy = '0;
      bit [7:0] free = '1;
      if (phy_cmd_valid[ch]) begin
        bit [4:0] op = phy_cmd_op[5*ch+:5];
        bit [3:0] bank = phy_cmd_bank[4*ch+:4];
        if (op == MDC_OP_REFPB) vt_pb_choice(ch, int'(bank[2:0]));
        if (mdc_dev_model::is_col(op) && vt_pb_accept[ch][bank].size() > 0) void'(vt_pb_accept[ch][bank].pop_front());
      end
      for (int b = 0; b < 16; b++)
        if (vt_pb_accept[ch][b].size() > 0) begin
          free[b%8] = 1'b0;
          if (vt_pb_accept[ch][b][0] + VT_PB_SETTLE <= vt_cycle) busy[b%8] = 1'b1;
        end
      vt_pb_busy[ch].push_back(busy);
      vt_pb_free[ch].push_back(free);
      if (vt_pb_busy[ch].size() > vt_pb_window) begin
        void'(vt_pb_busy[ch].pop_front());
        void'(vt_pb_free[ch].pop_front());
      end
    end
  endfunction

  always @(negedge clk) if (vt_pb_on && rst_n) vt_pb_sample();

  // Reads of one chunk to random rows of the given pairs of a channel
  function automatic void vt_pb_reads(int p, int ch, bit [7:0] pairs, int count);
    mdc_addr_map map = get_ref().map;
    int          list [$];
    for (int q = 0; q < 8; q++) if (pairs[q]) list.push_back(q);
    for (int i = 0; i < count; i++) begin
      int       q = list[$urandom_range(list.size() - 1)];
      bit [3:0] bank = 4'(q + 8 * int'($urandom_range(1)));
      void'(get_agent(p).read(6'($urandom_range(15)), 32'(map.encode(ch, bank, 16'($urandom_range(4000, 100)),
                                                                       6'($urandom_range(63)))), 0));
    end
  endfunction

  // Each round streams reads to some pairs, adds one read to each of a few
  // more, and opens an update window on both channels at once. The window
  // needs refresh headroom for UPD_WIN, which the engine pays with traffic
  // stopped and the queue frozen, so every choice in it is checked exactly.
  task automatic vt_test_refpb_idle_pair();
    int rounds = 8;
    // REF_PB is set before INIT_START and REF_EN only after the monitor starts
    vt_cfg.ctrl = vt_mt_bit(CTRL_REF_PB);
    vt_cfg.ref0 = {16'd0, 8'd255, 4'd8, 4'd8};
    vt_bring_up();
    vt_reg_wr(REG_MAINT_WIN, {8'd0, 8'd15, 8'd1, 8'd1});
    vt_cfg.ctrl = vt_mt_bit(CTRL_REF_EN) | vt_mt_bit(CTRL_REF_PB);
    for (int ch = 0; ch < 2; ch++) vt_dev(ch).start_refresh_check($time, 1'b1, 8, 8);
    vt_pb_reset();
    vt_pb_on = 1'b1;
    vt_reg_wr(REG_CTRL, vt_cfg.ctrl | vt_mt_bit(CTRL_SKIP_INIT));
    for (int r = 0; r < rounds; r++) begin
      bit [7:0] order[$];
      bit [7:0] stream = '0;
      bit [7:0] single = '0;
      int       pays [2];
      bit       opened [2];
      longint   stop;
      for (int q = 0; q < 8; q++) order.push_back(8'(q));
      order.shuffle();
      stream[order[0]] = 1'b1;
      stream[order[1]] = 1'b1;
      for (int k = 2; k < 4 + r % 2; k++) single[order[k]] = 1'b1;
      $display("NOTE refpb_idle_pair round %0d at cycle %0d: stream to pairs %b, one read to pairs %b, pairs %b idle", r,
               vt_cycle, stream, single, ~(stream | single));
      stop = vt_cycle + longint'($urandom_range(2500, 1200));
      while (vt_cycle < stop) begin
        for (int ch = 0; ch < 2; ch++) if (get_agent(1).outstanding() < 24) vt_pb_reads(1, ch, stream, 4);
        vt_cycles(8);
      end
      for (int ch = 0; ch < 2; ch++) vt_pb_reads(0, ch, single, $countones(single));
      for (int ch = 0; ch < 2; ch++) begin
        pays[ch]   = vt_pb_refpb[ch];
        opened[ch] = 1'b0;
      end
      g_phy[0].u_phy.request_update(200);
      g_phy[1].u_phy.request_update(200);
      for (int n = 0; n < 20000 && !(opened[0] && opened[1]); n++) begin
        @(posedge clk);
        for (int ch = 0; ch < 2; ch++)
          if (phy_upd_ack[ch] && !opened[ch]) begin
            opened[ch] = 1'b1;
            pays[ch]   = vt_pb_refpb[ch] - pays[ch];
          end
      end
      if (!(opened[0] && opened[1])) vt_fail($sformatf("round %0d: the update windows did not open", r));
      $display("RESULT refpb_idle_pair round %0d: %0d and %0d REFPB paid before the update windows opened", r, pays[0],
               pays[1]);
      for (int n = 0; n < 20000 && !(phy_upd_req == '0 && phy_upd_ack == '0); n++) @(posedge clk);
      vt_wait_idle(100000, "stream");
      vt_cycles(int'($urandom_range(400)));
    end
    for (int ch = 0; ch < 2; ch++) begin
      $display("RESULT refpb_idle_pair channel %0d: %0d REFPB, %0d rounds completed, %0d choices made while a pair of the round had no queued work",
               ch, vt_pb_refpb[ch], vt_pb_rounds[ch], vt_pb_strict[ch]);
      if (vt_pb_strict[ch] < rounds)
        vt_fail($sformatf("channel %0d: only %0d choices were checked against an idle pair", ch, vt_pb_strict[ch]));
    end
    vt_pb_on = 1'b0;
    vt_finish();
  endtask

  // ==========================================================================
  // Refresh programming outside the condition of section 12
  // ==========================================================================
  // Set 0 is given a tpbR2pbR longer than the per-bank interval at the
  // shortest multiplier of REF_RATE, so no engine can keep up once the device
  // reports a code with that multiplier (section 12.8). STATUS.REF_UNMET of
  // both channels must follow REF_EN and REF_RATE within 30 cycles, and
  // IRQ_STATUS.REF_UNMET_CHc must be set on each rise only. The device then
  // runs hot with no traffic, and every REFPB must follow the one before
  // within max(tpbR2pbR, tRPpb) + 8 cycles, the spacing the condition allows
  // the engine per refresh, while refreshes are owed. The deadline check of the device models
  // is off only while STATUS.REF_UNMET is 1 and the device runs hot. Every
  // other rule stays checked.
  task automatic vt_ru_expect(bit [1:0] status_exp, bit [1:0] irq_exp, string what);
    bit [31:0] status;
    bit [31:0] irq_bits;
    vt_cycles(30);
    vt_reg_rd(REG_STATUS, status);
    vt_reg_rd(REG_IRQ_STATUS, irq_bits);
    $display("RESULT ref_unmet %s: STATUS.REF_UNMET %b, IRQ_STATUS.REF_UNMET %b%b", what, status[STATUS_REF_UNMET_LSB+:2],
             irq_bits[IRQ_REF_UNMET_CH1], irq_bits[IRQ_REF_UNMET_CH0]);
    if (status[STATUS_REF_UNMET_LSB+:2] != status_exp)
      vt_fail($sformatf("%s: STATUS.REF_UNMET %b, %b expected (section 12.8)", what, status[STATUS_REF_UNMET_LSB+:2],
                        status_exp));
    if ({irq_bits[IRQ_REF_UNMET_CH1], irq_bits[IRQ_REF_UNMET_CH0]} != irq_exp)
      vt_fail($sformatf("%s: IRQ_STATUS.REF_UNMET %b%b, %b expected (section 12.8)", what, irq_bits[IRQ_REF_UNMET_CH1],
                        irq_bits[IRQ_REF_UNMET_CH0], irq_exp));
    vt_reg_wr(REG_IRQ_STATUS, vt_mt_bit(IRQ_REF_UNMET_CH0) | vt_mt_bit(IRQ_REF_UNMET_CH1));
  endtask

  task automatic vt_test_ref_unmet();
    mdc_timing_set s = vt_ts[0];
    bit [31:0]     inside_rate = 32'h2224_4888;
    bit [31:0]     reset_rate = 32'h1112_4888;
    int            tick = vt_mt_tick();
    int            hot_interval = ((int'(s.refipb) * 1) / 4) * tick;
    int            gaps [2];
    int            slow [2];
    longint        last [2];
    int            n;
    int            best;
    vt_ts[0].tpbr2pbr = 8'(hot_interval + 10);
    best = ((vt_ts[0].tpbr2pbr > vt_ts[0].trppb) ? int'(vt_ts[0].tpbr2pbr) : int'(vt_ts[0].trppb)) + 8;
    vt_cfg.ctrl = vt_mt_bit(CTRL_REF_PB);
    vt_cfg.ref0 = {16'd0, 8'd32, 4'd4, 4'd4};
    vt_bring_up();
    $display("NOTE ref_unmet: per-bank interval %0d cycles at the shortest multiplier, tpbR2pbR %0d cycles",
             hot_interval, vt_ts[0].tpbr2pbr);
    vt_ru_expect(2'b00, 2'b00, "refresh off");
    vt_cfg.ctrl = vt_mt_bit(CTRL_REF_EN) | vt_mt_bit(CTRL_REF_PB);
    vt_mt_start('0, {16'd4096, 16'd64}, VT_MT_PWR1_FREE, VT_MT_CAL_RESET, VT_MT_CAL_RESET,
                vt_mt_bit(REF_MR4_EN) | (32'd7 << REF_TEMP_CODE_LSB) | 32'd4);
    vt_ru_expect(2'b11, 2'b11, "refresh on, outside the condition");

    // Back inside with a longer shortest interval, and out again
    vt_reg_wr(REG_REF_RATE, inside_rate);
    for (int ch = 0; ch < 2; ch++) vt_dev(ch).ref_rate = inside_rate;
    vt_ru_expect(2'b00, 2'b00, "REF_RATE inside the condition");
    vt_reg_wr(REG_REF_RATE, reset_rate);
    for (int ch = 0; ch < 2; ch++) vt_dev(ch).ref_rate = reset_rate;
    vt_ru_expect(2'b11, 2'b11, "REF_RATE outside the condition again");

    // Hot device, no traffic
    for (int ch = 0; ch < 2; ch++) begin
      vt_dev(ch).stop_refresh_check("programming outside the condition of section 12 while the device runs hot");
      vt_dev(ch).set_temperature(3'd5);
      gaps[ch] = 0;
      slow[ch] = 0;
      last[ch] = -1;
    end
    for (n = 0; n < 40 * hot_interval; n++) begin
      @(negedge clk);
      for (int ch = 0; ch < 2; ch++)
        if (phy_cmd_valid[ch] && phy_cmd_op[5*ch+:5] == MDC_OP_REFPB) begin
          if (last[ch] >= 0 && n > 10 * hot_interval) begin
            gaps[ch]++;
            if (vt_cycle - last[ch] > longint'(best)) begin
              slow[ch]++;
              if (slow[ch] <= 4)
                $display("NOTE ref_unmet channel %0d: REFPB %0d cycles after the one before at cycle %0d", ch,
                         vt_cycle - last[ch], vt_cycle);
            end
          end
          last[ch] = vt_cycle;
        end
    end
    for (int ch = 0; ch < 2; ch++) begin
      $display("RESULT ref_unmet channel %0d: %0d REFPB gaps measured while the device ran hot, %0d longer than %0d cycles (tpbR2pbR %0d)",
               ch, gaps[ch], slow[ch], best, vt_ts[0].tpbr2pbr);
      if (gaps[ch] < 20) vt_fail($sformatf("channel %0d: only %0d REFPB gaps while refreshes were owed", ch, gaps[ch]));
      if (slow[ch] != 0)
        vt_fail($sformatf("channel %0d: %0d REFPB gaps longer than %0d cycles while refreshes were owed", ch, slow[ch], best));
    end
    vt_ru_expect(2'b11, 2'b00, "after the device ran hot");
    for (int ch = 0; ch < 2; ch++) vt_dev(ch).set_temperature(3'd0);
    vt_mt_on = 1'b0;
    vt_finish();
  endtask

  // ==========================================================================
  // Regulator shares and audio latency under saturation
  // ==========================================================================
  // Reads of four chunks, spread over both channels
  function automatic void vt_mt_saturate(int p, int depth, int region);
    mdc_axi_agent a = get_agent(p);
    int           len = (128 / PORT_BYTES[p]) - 1;
    while (a.outstanding() < depth) begin
      bit [31:0] addr = VT_MT_BASE + 32'h0100_0000 * 32'(region) + (32'($urandom_range(32'h3_FFFF)) & ~32'd127);
      if (pct_hit(25)) void'(a.write(6'($urandom_range(7)), addr, len));
      else void'(a.read(6'($urandom_range(7)), addr, len));
    end
  endfunction

  function automatic int vt_mt_audio_bound();
    return int'(vt_cfg.qos[3][31:16]) + 8 + 2 * vt_service_bound() + int'(vt_ts[0].rdly + vt_ts[0].rwin) + 2;
  endfunction

  // Service of each port per channel in the share window: cycles with a head
  // at the arbiter and insertions, from the arbiter's inputs and the queue's
  // insertion port, and column commands from the command slot. A chunk's port
  // is the region of its row (row bits [15:8] hold 0x0E plus the port).
  bit     vt_qs_on;
  longint vt_qs_head   [2][MDC_NUM_PORTS];
  longint vt_qs_ins    [2][MDC_NUM_PORTS];
  longint vt_qs_col    [2][MDC_NUM_PORTS];
  longint vt_qs_cycles;

  // Bucket model of section 10.4, run from reset on the arbiter's register
  // inputs, its heads and its grants. It counts the units that each bucket
  // drops at its DEPTH limit in the window, and its level is compared with
  // the arbiter's own bucket in every cycle.
  int     vt_qs_bucket  [2][MDC_NUM_PORTS];
  bit     vt_qs_granted [2][MDC_NUM_PORTS];
  longint vt_qs_dropped [2][MDC_NUM_PORTS];
  int     vt_qs_mismatch;
  bit     vt_qs_reset_seen;

  function automatic int vt_qs_port(bit [15:0] row);
    return int'(row[15:8]) - int'(VT_MT_BASE[31:24]);
  endfunction

  function automatic void vt_qs_sample(int ch, bit [3:0] head_rd, bit [3:0] head_wr, bit ins, bit [15:0] ins_row);
    int p;
    for (int q = 0; q < MDC_NUM_PORTS; q++) if (head_rd[q] || head_wr[q]) vt_qs_head[ch][q]++;
    p = vt_qs_port(ins_row);
    if (ins && p >= 0 && p < MDC_NUM_PORTS) vt_qs_ins[ch][p]++;
    p = vt_qs_port(phy_cmd_row[16*ch+:16]);
    if (phy_cmd_valid[ch] && mdc_dev_model::is_col(phy_cmd_op[5*ch+:5]) && p >= 0 && p < MDC_NUM_PORTS) vt_qs_col[ch][p]++;
  endfunction

  function automatic void vt_qs_model(int ch, bit rst, bit [127:0] qos, bit [3:0] head_rd, bit [3:0] head_wr,
                                      bit ins, bit [1:0] ins_port, bit [63:0] level);
    for (int p = 0; p < MDC_NUM_PORTS; p++) begin
      int rate = int'(qos[32*p+:8]);
      int cap = 256 * int'(qos[32*p+8+:8]);
      bit head = head_rd[p] || head_wr[p];
      int filled;
      // Flops hold random values until the first reset
      if (!rst) begin
        vt_qs_bucket[ch][p]  = 0;
        vt_qs_granted[ch][p] = 1'b0;
        vt_qs_reset_seen     = 1'b1;
        continue;
      end
      if (!vt_qs_reset_seen) continue;
      if (int'(level[16*p+:16]) != vt_qs_bucket[ch][p]) begin
        vt_qs_mismatch++;
        if (vt_qs_mismatch <= 4)
          $display("NOTE qos_share ch%0d port %0d: bucket %0d units, model %0d at cycle %0d", ch, p, level[16*p+:16],
                   vt_qs_bucket[ch][p], vt_cycle);
      end
      filled = vt_qs_bucket[ch][p] + rate;
      if (!head && filled > cap) begin
        if (vt_qs_on) vt_qs_dropped[ch][p] += longint'(filled - cap);
        filled = cap;
      end
      if (filled > 65535) filled = 65535;
      if (vt_qs_granted[ch][p]) filled = (filled >= 256) ? filled - 256 : 0;
      vt_qs_bucket[ch][p]  = filled;
      vt_qs_granted[ch][p] = ins && (ins_port == 2'(p));
    end
  endfunction

  always @(negedge clk) begin
    if (vt_qs_on) begin
      vt_qs_cycles++;
      vt_qs_sample(0, u_dut.g_ch[0].u_qos_arb.hz_rd_valid, u_dut.g_ch[0].u_qos_arb.hz_wr_valid,
                   u_dut.g_ch[0].u_chan.ins_valid, u_dut.g_ch[0].u_chan.ins_row);
      vt_qs_sample(1, u_dut.g_ch[1].u_qos_arb.hz_rd_valid, u_dut.g_ch[1].u_qos_arb.hz_wr_valid,
                   u_dut.g_ch[1].u_chan.ins_valid, u_dut.g_ch[1].u_chan.ins_row);
    end
    vt_qs_model(0, u_dut.g_ch[0].u_qos_arb.rst_n, u_dut.g_ch[0].u_qos_arb.cfg_qos,
                u_dut.g_ch[0].u_qos_arb.hz_rd_valid, u_dut.g_ch[0].u_qos_arb.hz_wr_valid,
                u_dut.g_ch[0].u_qos_arb.ins_valid, u_dut.g_ch[0].u_qos_arb.ins_port,
                {u_dut.g_ch[0].u_qos_arb.g_bucket[3].qos_token_q, u_dut.g_ch[0].u_qos_arb.g_bucket[2].qos_token_q,
                 u_dut.g_ch[0].u_qos_arb.g_bucket[1].qos_token_q, u_dut.g_ch[0].u_qos_arb.g_bucket[0].qos_token_q});
    vt_qs_model(1, u_dut.g_ch[1].u_qos_arb.rst_n, u_dut.g_ch[1].u_qos_arb.cfg_qos,
                u_dut.g_ch[1].u_qos_arb.hz_rd_valid, u_dut.g_ch[1].u_qos_arb.hz_wr_valid,
                u_dut.g_ch[1].u_qos_arb.ins_valid, u_dut.g_ch[1].u_qos_arb.ins_port,
                {u_dut.g_ch[1].u_qos_arb.g_bucket[3].qos_token_q, u_dut.g_ch[1].u_qos_arb.g_bucket[2].qos_token_q,
                 u_dut.g_ch[1].u_qos_arb.g_bucket[1].qos_token_q, u_dut.g_ch[1].u_qos_arb.g_bucket[0].qos_token_q});
  end

  task automatic vt_test_qos_share();
    int         rates [MDC_NUM_PORTS] = '{32, 8, 12, 8};
    int         depth = 16;
    int         window = 20000;
    longint     bytes0 [MDC_NUM_PORTS];
    longint     start;
    int         worst = 0;
    int         probes = 0;
    int         bound;
    mdc_axi_txn audio [$];
    vt_cfg.txq_cfg = 32'h0200_2004;
    // +qos_rateP=N sets the RATE of port P and its expected share
    foreach (rates[p]) void'($value$plusargs($sformatf("qos_rate%0d=%%d", p), rates[p]));
    foreach (rates[p]) vt_cfg.qos[p] = {16'd512, 8'(depth), 8'(rates[p])};
    vt_bring_up();
    bound = vt_mt_audio_bound();
    for (int i = 0; i < 40; i++)
      for (int p = 0; p < 3; p++) vt_mt_saturate(p, 24, p);
    vt_cycles(2000);
    for (int p = 0; p < MDC_NUM_PORTS; p++) bytes0[p] = get_agent(p).rd_bytes + get_agent(p).w_bytes;
    start = vt_cycle;
    vt_qs_on = 1'b1;
    vt_buf_clear();
    vt_buf_on = 1'b1;
    while (vt_cycle < start + window) begin
      for (int p = 0; p < 3; p++) vt_mt_saturate(p, 24, p);
      if (audio.size() == 0 || audio[$].done) begin
        audio.push_back(get_agent(3).read(6'(probes % 8), VT_MT_BASE + 32'h0300_0000 + 32'(32 * $urandom_range(65535)), 3));
        probes++;
      end
      vt_cycles(20);
    end
    vt_qs_on = 1'b0;
    vt_buf_on = 1'b0;
    vt_buf_port_rows();

    // Share of section 10.4 per channel: RATE over the window, less the
    // units dropped at DEPTH without a head, less DEPTH chunks
    for (int ch = 0; ch < 2; ch++)
      for (int p = 0; p < MDC_NUM_PORTS; p++) begin
        real share = (real'(rates[p]) * real'(vt_qs_cycles) - real'(vt_qs_dropped[ch][p])) / 256.0 - real'(depth);
        $display("RESULT qos_share ch%0d port %0d: head at the arbiter %0.1f%% of %0d cycles, %0d inserted, %0d column commands, %0.1f chunks dropped without a head, share %0.1f",
                 ch, p, 100.0 * real'(vt_qs_head[ch][p]) / real'(vt_qs_cycles), vt_qs_cycles, vt_qs_ins[ch][p],
                 vt_qs_col[ch][p], real'(vt_qs_dropped[ch][p]) / 256.0, share);
        if (p < 3 && real'(vt_qs_ins[ch][p]) < share)
          vt_fail($sformatf("channel %0d inserted %0d chunks of port %0d, below its share of %0.1f", ch, vt_qs_ins[ch][p], p,
                            share));
      end
    if (vt_qs_mismatch != 0) vt_fail($sformatf("%0d bucket levels differ from the model of section 10.4", vt_qs_mismatch));

    // Over both channels the port moves what its master keeps outstanding
    // allows, so this figure is printed and not checked
    for (int p = 0; p < MDC_NUM_PORTS; p++) begin
      real chunks = real'(get_agent(p).rd_bytes + get_agent(p).w_bytes - bytes0[p]) / 32.0;
      $display("RESULT qos_share port %0d: RATE %0d, %0.1f chunks at the port in %0d cycles (%0.4f per cycle and channel), %0.1f with a head at both channels throughout",
               p, rates[p], chunks, vt_cycle - start, chunks / 2.0 / real'(vt_cycle - start),
               2.0 * real'(rates[p]) * real'(vt_cycle - start) / 256.0 - 2.0 * real'(depth));
    end
    for (int p = 0; p < 3; p++) get_agent(p).cut();
    vt_wait_idle(400000, "saturating traffic");
    foreach (audio[i]) if (audio[i].t_resp - audio[i].t_addr > longint'(worst)) worst = int'(audio[i].t_resp - audio[i].t_addr);
    $display("RESULT qos_share: %0d audio reads, worst latency %0d cycles, bound %0d", probes, worst, bound);
    if (worst > bound) vt_fail($sformatf("audio read latency %0d cycles over the bound %0d", worst, bound));
    vt_finish();
  endtask

  // ==========================================================================
  // Display urgency levels under saturation
  // ==========================================================================
  task automatic vt_test_qos_urgency();
    int  levels [4] = '{0, 1, 2, 3};
    real mean     [2][4];
    int  worst_audio = 0;
    int  bound;
    vt_cfg.txq_cfg = 32'h0200_2004;
    vt_cfg.qos[0]  = {16'd512, 8'd16, 8'd32};
    vt_cfg.qos[1]  = {16'd512, 8'd16, 8'd32};
    vt_cfg.qos[2]  = {16'd512, 8'd16, 8'd0};
    vt_cfg.qos[3]  = {16'd512, 8'd16, 8'd8};
    vt_bring_up();
    bound = vt_mt_audio_bound();
    for (int pass = 0; pass < 2; pass++) begin
      int urg_level = (pass == 0) ? 2 : 0;
      vt_reg_wr(REG_SCHED1, {22'd0, 2'(urg_level), 8'd0});
      foreach (levels[i]) begin
        longint total = 0;
        int     count = 0;
        int     level = levels[i];
        longint start;
        if (pass == 1 && level > 1) continue;
        axi2_urgency = 2'(level);
        for (int j = 0; j < 40; j++)
          for (int p = 0; p < 2; p++) vt_mt_saturate(p, 24, p);
        vt_cycles(1000);
        start = vt_cycle;
        while (vt_cycle < start + 5000) begin
          mdc_axi_txn r;
          mdc_axi_txn a;
          for (int p = 0; p < 2; p++) vt_mt_saturate(p, 24, p);
          r = get_agent(2).read(6'(count % 8), VT_MT_BASE + 32'h0200_0000 + 32'(32 * $urandom_range(65535)), 1);
          a = get_agent(3).read(6'(count % 8), VT_MT_BASE + 32'h0300_0000 + 32'(32 * $urandom_range(65535)), 3);
          while (!r.done || !a.done) begin
            vt_cycles(10);
            for (int p = 0; p < 2; p++) vt_mt_saturate(p, 24, p);
            if (vt_cycle > start + 60000) begin
              vt_fail($sformatf("urgency %0d: a probe read did not complete", level));
              vt_finish();
            end
          end
          total += r.t_resp - r.t_addr;
          count++;
          if (a.t_resp - a.t_addr > longint'(worst_audio)) worst_audio = int'(a.t_resp - a.t_addr);
        end
        mean[pass][level] = real'(total) / real'(count);
        $display("RESULT qos_urgency URG_LEVEL %0d urgency %0d: %0d display reads, mean latency %0.1f cycles (%s)",
                 urg_level, level, count, mean[pass][level],
                 (level != 0 && level >= urg_level) ? "urgent" : "not urgent");
      end
    end
    axi2_urgency = 2'd0;
    for (int p = 0; p < 2; p++) get_agent(p).cut();
    vt_wait_idle(400000, "saturating traffic");

    // Urgent reads pass the saturating ports; non-urgent ones of a port
    // without tokens wait behind them.
    if (!(mean[0][2] < mean[0][0] && mean[0][2] < mean[0][1] && mean[0][3] < mean[0][0] && mean[0][3] < mean[0][1]))
      vt_fail("with URG_LEVEL 2, levels 2 and 3 were not served ahead of levels 0 and 1");
    if (!(mean[1][1] < mean[1][0]))
      vt_fail("with URG_LEVEL 0, level 1 was not served ahead of level 0, which is never urgent");
    $display("RESULT qos_urgency: worst audio latency %0d cycles, bound %0d", worst_audio, bound);
    if (worst_audio > bound) vt_fail($sformatf("audio read latency %0d cycles over the bound %0d", worst_audio, bound));
    vt_finish();
  endtask

  // ==========================================================================
  // Test list
  // ==========================================================================
  `VT_TEST("refresh_ab", 300000, vt_test_refresh(1'b0))
  `VT_TEST("refresh_pb", 300000, vt_test_refresh(1'b1))
  `VT_TEST("pwr_idle", 1000000, vt_test_pwr_idle())
  `VT_TEST("pwr_wake_urgent", 1000000, vt_test_pwr_wake_urgent())
  `VT_TEST("pwr_sr_owed", 1000000, vt_test_pwr_sr_owed())
  `VT_TEST("cal_zq", 500000, vt_test_cal_zq())
  `VT_TEST("cal_zq_mr4", 500000, vt_test_cal_zq(1'b1))
  `VT_TEST("cal_train_update", 1000000, vt_test_cal_train_update())
  `VT_TEST("ref_temp", 1000000, vt_test_ref_temp())
  `VT_TEST("qos_share", 400000, vt_test_qos_share())
  `VT_TEST("qos_urgency", 600000, vt_test_qos_urgency())
  `VT_TEST("cal_zq_ref_owed", 600000, vt_test_cal_zq_ref_owed())
  `VT_TEST("refpb_idle_pair", 500000, vt_test_refpb_idle_pair())
  `VT_TEST("ref_unmet", 400000, vt_test_ref_unmet())
