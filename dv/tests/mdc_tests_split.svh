// ============================================================================
// mdc_tests_split.svh : aligned all-bank refresh against power-down
// ============================================================================

  // ==========================================================================
  // Case monitor
  // ==========================================================================
  // The case of a round is a cycle in which both engines owe a refresh, the
  // power-state manager of one channel is outside its active state (entering,
  // in or leaving power-down) and the other channel is ready for a paired
  // REFAB. A withdrawn entry is a PREA or PDE request of the manager that
  // ends without its command while both engines owe a refresh. Judgement is
  // left to the join monitor and to the sequencer checker's assertion of
  // section 12.7. These counts only show that the sweep reaches the case.
  localparam int VT_SP_ACTIVE = 0;
  localparam int VT_SP_PD_PREA = 1;
  localparam int VT_SP_PD_ENTER = 2;

  bit     vt_sp_on;
  bit     vt_sp_case     [2];
  bit     vt_sp_withdrawn[2];
  int     vt_sp_state_q  [2];
  longint vt_sp_due;
  int     vt_sp_refab    [2];
  int     vt_sp_pairs;

  function automatic int vt_sp_debt(int ch);
    return (ch == 0) ? int'(u_dut.g_ch[0].u_chan.u_refresh.ref_debt_q) :
        int'(u_dut.g_ch[1].u_chan.u_refresh.ref_debt_q);
  endfunction

  function automatic int vt_sp_state(int ch);
    return (ch == 0) ? int'(u_dut.g_ch[0].u_chan.u_power.pwr_state_q) :
        int'(u_dut.g_ch[1].u_chan.u_power.pwr_state_q);
  endfunction

  function automatic bit vt_sp_ready(int ch);
    return (ch == 0) ? u_dut.g_ch[0].u_chan.ref_ab_ready : u_dut.g_ch[1].u_chan.ref_ab_ready;
  endfunction

  always @(posedge clk)
    if (rst_n && u_dut.g_ch[0].u_chan.u_refresh.ref_due_q) vt_sp_due = vt_cycle;

  always @(negedge clk) begin
    if (vt_sp_on && rst_n) begin
      bit owed;
      owed = vt_sp_debt(0) > 0 && vt_sp_debt(1) > 0;
      for (int ch = 0; ch < 2; ch++) begin
        int state;
        state = vt_sp_state(ch);
        if (owed && state != VT_SP_ACTIVE && vt_sp_ready(1 - ch)) vt_sp_case[ch] = 1'b1;
        if (owed && state == VT_SP_ACTIVE &&
            (vt_sp_state_q[ch] == VT_SP_PD_PREA || vt_sp_state_q[ch] == VT_SP_PD_ENTER))
          vt_sp_withdrawn[ch] = 1'b1;
        vt_sp_state_q[ch] = state;
        if (phy_cmd_valid[ch] && phy_cmd_op[5*ch+:5] == MDC_OP_REFAB) vt_sp_refab[ch]++;
      end
      if (phy_cmd_valid == 2'b11 && phy_cmd_op[4:0] == MDC_OP_REFAB && phy_cmd_op[9:5] == MDC_OP_REFAB)
        vt_sp_pairs++;
    end
  end

  // ==========================================================================
  // Sweep
  // ==========================================================================
  // Both channels sit idle in power-down with PULLIN at 0, so every due
  // leaves both engines owing one refresh and both leave power-down for it.
  // One round places a one-chunk read of channel c at a cycle offset from a
  // due. Rows are closed after each access, so a channel that is awake at
  // the due is ready at once while the other one still leaves power-down.
  // Early offsets put the channel's own power-down entry onto the due, where
  // the refresh request withdraws it. Later ones wake the channel for
  // traffic just before or after the other channel is ready, or while it
  // leaves power-down for the join.
  //
  // Each round takes the first due at which both channels have been in
  // power-down for at least tCKE when the round starts, so that no exit
  // waits for tCKE. Rounds then follow one due apart.
  localparam int VT_SP_MIN_CASES = 16;

  typedef struct {
    int rounds;
    int cases     [2];
    int withdrawn [2];
  } vt_sp_tally_t;

  function automatic vt_sp_tally_t vt_sp_tally_clear();
    vt_sp_tally_t t;
    t.rounds = 0;
    for (int c = 0; c < 2; c++) begin
      t.cases[c]     = 0;
      t.withdrawn[c] = 0;
    end
    return t;
  endfunction

  // Cycle of the PDE of a channel in power-down, or -1
  function automatic longint vt_sp_pd_since(int ch);
    for (int i = vt_rv_log[ch].size() - 1; i >= 0; i--) begin
      if (vt_rv_log[ch][i].op == MDC_OP_PDE) return vt_rv_log[ch][i].at;
      if (vt_rv_log[ch][i].op == MDC_OP_PDX) return -1;
    end
    return -1;
  endfunction

  task automatic vt_sp_wait_pd(longint limit);
    longint start = vt_cycle;
    while (vt_sp_pd_since(0) < 0 || vt_sp_pd_since(1) < 0) begin
      if (vt_cycle - start > limit) begin
        vt_fail($sformatf("channels not both in power-down within %0d cycles of cycle %0d", limit, start));
        $fatal(1, "%s: no power-down between rounds", vt_name);
      end
      @(negedge clk);
    end
  endtask

  task automatic vt_sp_sweep(string what, int first, int last, bit urgent, ref vt_sp_tally_t tally);
    longint interval = longint'(vt_ts[0].refiab) * longint'((vt_ts[0].tick == 0) ? 1 : vt_ts[0].tick);
    longint settle = longint'(vt_ts[0].tcke);
    for (int offset = first; offset <= last; offset++) begin
      for (int c = 0; c < 2; c++) begin
        longint     mark = vt_sp_due + interval;
        longint     from = longint'((offset < -8) ? offset : -8);
        longint     since;
        mdc_axi_txn r;
        vt_sp_wait_pd(interval);
        since = (vt_sp_pd_since(0) > vt_sp_pd_since(1)) ? vt_sp_pd_since(0) : vt_sp_pd_since(1);
        while (mark + from < vt_cycle + 1 || mark + from < since + settle) mark += interval;
        while (vt_cycle < mark + from) @(negedge clk);
        vt_sp_case      = '{1'b0, 1'b0};
        vt_sp_withdrawn = '{1'b0, 1'b0};
        while (vt_cycle < mark + longint'(offset)) @(negedge clk);
        if (urgent) axi2_urgency = 2'd3;
        r = vt_rv_read(0, c, 4'(offset & 15), 16'(100 + tally.rounds % 512), 6'(offset & 63), 1);
        vt_wait_txn(r, 20000);
        while (vt_cycle < mark + 320) @(negedge clk);
        axi2_urgency = 2'd0;
        tally.rounds++;
        if (vt_sp_case[c] || vt_sp_case[1-c]) tally.cases[c]++;
        if (vt_sp_withdrawn[c] || vt_sp_withdrawn[1-c]) tally.withdrawn[c]++;
      end
    end
    $display("RESULT %s: %0d rounds, case reached in %0d (read on channel 0) and %0d (read on channel 1), entry withdrawn in %0d and %0d",
             what, tally.rounds, tally.cases[0], tally.cases[1], tally.withdrawn[0], tally.withdrawn[1]);
  endtask

  task automatic vt_test_sp_join_pd();
    vt_sp_tally_t plain;
    vt_sp_tally_t urgent;
    vt_ts[0].refiab = 16;
    vt_cfg.ctrl   = 32'd1 << CTRL_REF_EN;
    vt_cfg.ref0   = 32'h0000_2008;
    vt_cfg.sched1 = VT_RV_SCHED1_CLOSED;
    vt_bring_up();
    vt_rv_refresh_check(1'b0);
    vt_knobs(0, 0, 100, 100);
    vt_reg_wr(REG_PWR0, {16'hFFFF, 16'd48});
    vt_reg_wr(REG_PWR1, {8'd0, 8'hFF, 8'hFF, 8'hFF});
    axi2_urgency = 2'd0;
    vt_rv_start();
    vt_rv_ctrl((32'd1 << CTRL_REF_EN) | (32'd1 << CTRL_PD_EN));
    vt_cycles(2000);
    for (int ch = 0; ch < 2; ch++)
      if (vt_rv_count(ch, MDC_OP_PDE, 0, vt_cycle) == 0) vt_fail($sformatf("channel %0d never entered power-down", ch));
    vt_sp_on = 1'b1;

    plain = vt_sp_tally_clear();
    vt_sp_sweep("join_pd read", -110, 40, 1'b0, plain);

    // Urgency level 3 allows no power state, so an entry picked under it is
    // dropped, the read channel stays awake, and a channel in power-down
    // stays there until it is needed.
    urgent = vt_sp_tally_clear();
    vt_sp_sweep("join_pd read under urgency 3", -90, 20, 1'b1, urgent);

    vt_sp_on = 1'b0;
    $display("RESULT join_pd: REFAB %0d and %0d, %0d paired", vt_sp_refab[0], vt_sp_refab[1], vt_sp_pairs);
    for (int c = 0; c < 2; c++) begin
      if (plain.cases[c] < VT_SP_MIN_CASES)
        vt_fail($sformatf("read on channel %0d: case reached in %0d rounds, at least %0d expected", c, plain.cases[c],
                          VT_SP_MIN_CASES));
      if (urgent.cases[c] < VT_SP_MIN_CASES)
        vt_fail($sformatf("read on channel %0d under urgency: case reached in %0d rounds, at least %0d expected", c,
                          urgent.cases[c], VT_SP_MIN_CASES));
    end
    vt_rv_ctrl(32'd1 << CTRL_REF_EN);
    vt_finish();
  endtask

  // ==========================================================================
  // Pull-ins of two idle channels with open banks
  // ==========================================================================
  // No power state is allowed, and both channels hold an open row when they
  // go idle, so each pull-in starts with a PREA. The last reads of the two
  // channels are swept against each other. The refresh check starts two
  // cycles after the REFAB pair of a pull-in, once the engines have pulled
  // in to the limit, as in the power tests that start it after bring-up. The
  // debts that the join monitor takes from the device model must therefore
  // count the refreshes issued before the check. A round reaches its case
  // when both channels put out a PREA of a pull-in within 16 cycles.
  localparam int VT_SP_NEAR = 16;

  longint vt_sp_prea [2];
  longint vt_sp_lone [2];
  int     vt_sp_lone_n;
  int     vt_sp_lone_near;

  always @(negedge clk) begin
    if (vt_sp_on && rst_n) begin
      bit both;
      both = phy_cmd_valid == 2'b11 && phy_cmd_op[4:0] == MDC_OP_REFAB && phy_cmd_op[9:5] == MDC_OP_REFAB;
      for (int ch = 0; ch < 2; ch++) begin
        if (phy_cmd_valid[ch] && phy_cmd_op[5*ch+:5] == MDC_OP_PREA) vt_sp_prea[ch] = vt_cycle;
        if (phy_cmd_valid[ch] && phy_cmd_op[5*ch+:5] == MDC_OP_REFAB && !both) begin
          vt_sp_lone_n++;
          if (vt_sp_lone[1-ch] >= 0 && vt_cycle - vt_sp_lone[1-ch] <= 64) vt_sp_lone_near++;
          vt_sp_lone[ch] = vt_cycle;
        end
      end
    end
  end

  task automatic vt_test_sp_pullin_apart();
    longint interval;
    int     rounds = 0;
    int     near = 0;
    vt_ts[0].refiab = 16;
    vt_cfg.ctrl = 32'd1 << CTRL_REF_EN;
    vt_cfg.ref0 = 32'h0000_2088;
    vt_bring_up();
    interval = longint'(vt_ts[0].refiab) * longint'((vt_ts[0].tick == 0) ? 1 : vt_ts[0].tick);
    vt_knobs(0, 0, 100, 100);
    vt_knobs(1, 0, 100, 100);
    vt_reg_wr(REG_PWR0, {16'hFFFF, 16'd16});
    vt_reg_wr(REG_PWR1, {8'hFF, 8'hFF, 8'hFF, 8'd0});
    axi2_urgency = 2'd0;
    vt_rv_ctrl((32'd1 << CTRL_REF_EN) | (32'd1 << CTRL_PD_EN));
    vt_cycles(2000);
    begin
      longint due = vt_sp_due;
      int     n = 0;
      while (vt_sp_due == due && n < 2 * int'(interval)) begin
        @(negedge clk);
        n++;
      end
      while (!(phy_cmd_valid[0] && phy_cmd_op[4:0] == MDC_OP_REFAB) && n < 2 * int'(interval)) begin
        @(negedge clk);
        n++;
      end
      if (n >= 2 * int'(interval)) begin
        vt_fail("no pull-in after a due of the idle channels");
        $fatal(1, "%s: no pull-in", vt_name);
      end
    end
    vt_cycles(2);
    for (int ch = 0; ch < 2; ch++) vt_dev(ch).start_refresh_check($time, 1'b0, 8, 8);
    vt_sp_lone = '{-1, -1};
    vt_sp_on   = 1'b1;

    for (int apart = -VT_SP_NEAR; apart <= VT_SP_NEAR; apart++) begin
      for (int lead = 0; lead < 3; lead++) begin
        longint     mark = vt_sp_due + interval;
        longint     start;
        mdc_axi_txn r [2];
        int         first = (apart < 0) ? 1 : 0;
        int         gap = (apart < 0) ? -apart : apart;
        while (mark - 40 - 24 * lead < vt_cycle + 8) mark += interval;
        start = mark - 40 - 24 * lead;
        vt_sp_prea = '{-1000, -1000};
        while (vt_cycle < start) @(negedge clk);
        r[first] = vt_rv_read(first, first, 4'(5 + lead), 16'(200 + rounds % 256), 6'(apart & 63), 2);
        while (vt_cycle < start + gap) @(negedge clk);
        r[1-first] = vt_rv_read(1 - first, 1 - first, 4'(9 + lead), 16'(200 + rounds % 256), 6'(apart & 63), 2);
        vt_wait_txn(r[0], 20000);
        vt_wait_txn(r[1], 20000);
        while (vt_cycle < mark + 400) @(negedge clk);
        rounds++;
        if (vt_sp_prea[0] > start && vt_sp_prea[1] > start &&
            vt_sp_prea[0] - vt_sp_prea[1] <= VT_SP_NEAR && vt_sp_prea[1] - vt_sp_prea[0] <= VT_SP_NEAR)
          near++;
      end
    end
    vt_sp_on = 1'b0;
    $display("RESULT pullin_apart: %0d rounds, PREA of both channels within %0d cycles in %0d", rounds, VT_SP_NEAR, near);
    $display("RESULT pullin_apart: %0d lone REFABs, %0d within 64 cycles of a lone REFAB of the other channel, %0d paired",
             vt_sp_lone_n, vt_sp_lone_near, vt_sp_pairs);
    if (near < rounds / 2) vt_fail($sformatf("both channels pulled in with a PREA in only %0d of %0d rounds", near, rounds));
    vt_rv_ctrl(32'd1 << CTRL_REF_EN);
    vt_finish();
  endtask

  // ==========================================================================
  // Test list
  // ==========================================================================
  `VT_TEST("split_join_pd",       1500000, vt_test_sp_join_pd())
  `VT_TEST("split_pullin_apart",  1500000, vt_test_sp_pullin_apart())
