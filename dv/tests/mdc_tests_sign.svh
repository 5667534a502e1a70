// ============================================================================
// mdc_tests_sign.svh : write cap, split refresh pair and pull-in limit tests
// ============================================================================

  // ==========================================================================
  // Queue admission with no write cap
  // ==========================================================================
  // A read backlog on channel 0 keeps the read batch going while writes from
  // every port arrive. With starvation off, BATCH_MIN and BATCH_MAX at 0 and
  // URG_RSV at 0, the batch can turn to writes while reads are still queued
  // only once WR_HI write entries are queued (section 11.3). A cap of
  // VT_SG_WR_HI-1 must therefore keep every write behind the last read, and
  // a WR_CAP of 0 must let the turn come early (section 10.3).
  localparam int VT_SG_WR_HI = 44;
  localparam int VT_SG_READS = 240;
  localparam int VT_SG_WRITES = 16;
  localparam int VT_SG_EARLY = 20;

  task automatic vt_sg_cap_round(int cap, int round, output int rd_after, output int writes);
    int         rds = 0;
    int         rd_at_turn = -1;
    mdc_axi_txn wr [$];
    vt_reg_wr(REG_TXQ_CFG, 32'(cap) << TXQ_WR_CAP_LSB);
    for (int i = 0; i < VT_SG_READS; i++)
      void'(vt_rv_read(1, 0, 4'(i % 16), 16'(100 + 200 * round + i / 16), 6'(i % 64), i % 16));
    for (int j = 0; j < VT_SG_WRITES; j++)
      for (int p = 0; p < MDC_NUM_PORTS; p++)
        wr.push_back(vt_rv_write(p, 0, 4'(j % 16), 16'(1000 + 200 * round + p), 6'(j), 20 + j % 8));

    // RD and the first WR on channel 0
    while (!vt_all_idle()) begin
      @(negedge clk);
      if (phy_cmd_valid[0] && phy_cmd_op[4:0] == MDC_OP_RD) rds++;
      if (phy_cmd_valid[0] && rd_at_turn < 0 && (phy_cmd_op[4:0] == MDC_OP_WR || phy_cmd_op[4:0] == MDC_OP_MWR))
        rd_at_turn = rds;
    end
    rd_after = (rd_at_turn < 0) ? 0 : rds - rd_at_turn;
    writes = 0;
    foreach (wr[k]) if (wr[k].done) writes++;
    $display("RESULT wr_cap_zero: WR_CAP %0d, %0d of %0d RD after the first WR, %0d of %0d writes complete", cap,
             rd_after, rds, writes, wr.size());

    // Every written chunk is read back and compared by the reference model
    foreach (wr[k]) void'(get_agent(wr[k].port).read(6'(30), wr[k].addr, wr[k].len));
    vt_wait_idle(40000, "read back of the writes");
  endtask

  task automatic vt_test_sg_wr_cap_zero();
    int rd_after;
    int writes;
    vt_cfg.sched0 = 32'(VT_SG_WR_HI);
    vt_bring_up();
    for (int p = 0; p < MDC_NUM_PORTS; p++) vt_knobs(p, 0, 100, 100);

    // A cap just below WR_HI holds the writes behind the reads
    vt_sg_cap_round(VT_SG_WR_HI - 1, 0, rd_after, writes);
    if (writes != VT_SG_WRITES * MDC_NUM_PORTS) vt_fail($sformatf("WR_CAP %0d: %0d writes complete", VT_SG_WR_HI - 1, writes));
    if (rd_after != 0)
      vt_fail($sformatf("WR_CAP %0d: %0d RD after the first WR, so the batch turned below WR_HI %0d", VT_SG_WR_HI - 1,
                        rd_after, VT_SG_WR_HI));

    // No cap lets the write entries reach WR_HI under the read backlog
    vt_sg_cap_round(0, 1, rd_after, writes);
    if (writes != VT_SG_WRITES * MDC_NUM_PORTS) vt_fail($sformatf("WR_CAP 0: %0d writes complete", writes));
    if (rd_after < VT_SG_EARLY)
      vt_fail($sformatf("WR_CAP 0: only %0d RD after the first WR, the queue never held %0d writes (section 10.3)",
                        rd_after, VT_SG_WR_HI));
    vt_finish();
  endtask

  // ==========================================================================
  // Split all-bank pair at the all-bank row of the programming condition
  // ==========================================================================
  // The interval is twice tRFCab+tRPab+8 (378 cycles at the top set point),
  // with one-cycle ticks, so the device model places dues to the cycle and
  // traffic still moves between refreshes. PHY update windows of up to UPD_WIN intervals on one channel
  // at a time make the other channel refresh alone at its deadline. The
  // later REFAB of each split pair is then timed from its own deadline, or
  // from the end of its window, against the wait that the first all-bank
  // row allows one refresh (sections 12.7 and 12.8).
  longint vt_sg_deadline [2];
  longint vt_sg_win_end  [2];
  bit     vt_sg_on;

  function automatic int vt_sg_debt(int ch);
    mdc_dev_model d = vt_dev(ch);
    return int'(d.ref_due - d.ref_issued);
  endfunction

  always @(negedge clk) begin
    if (vt_sg_on && rst_n)
      for (int ch = 0; ch < 2; ch++) begin
        automatic int limit = int'(vt_cfg.ref0[3:0]);
        if (vt_sg_deadline[ch] < 0 && vt_sg_debt(ch) >= ((limit > 1) ? limit : 1)) vt_sg_deadline[ch] = vt_cycle;
        if (phy_upd_ack[ch]) vt_sg_win_end[ch] = vt_cycle + 1;
      end
  end

  task automatic vt_test_sg_review_t11();
    mdc_timing_set s;
    int            budget;
    int            splits = 0;
    int            worst = 0;
    int            refabs = 0;
    bit     [31:0] status;
    bit            lone_q [2];
    longint        lone_at [2];
    vt_cfg.ctrl = 32'd1 << CTRL_REF_EN;
    vt_cfg.ref0 = 32'h0000_2012;
    s = vt_ts[0];
    s.tick   = 1;
    budget   = vt_dr_ab_row(s);
    s.refiab = 2 * int'(s.trfcab + s.trpab + 8);
    if (!vt_dr_ab_inside(s)) vt_fail("the interval is outside the all-bank rows of section 12.8");
    vt_bring_up();
    vt_reg_wr(REG_MAINT_WIN, 32'h0001_0101);
    for (int ch = 0; ch < 2; ch++) vt_dev(ch).start_refresh_check($time, 1'b0, 2, 1);
    vt_cycles(40);
    vt_reg_rd(REG_STATUS, status);
    if (status[STATUS_REF_UNMET_LSB+:2] != 2'b00)
      vt_fail($sformatf("STATUS.REF_UNMET %0b with the interval inside the all-bank rows", status[STATUS_REF_UNMET_LSB+:2]));
    $display("NOTE review_t11: interval %0d cycles, tRFCab %0d, H %0d, wait allowed %0d, POSTPONE 2, PULLIN 1, UPD_WIN 1",
             s.refiab, s.trfcab, vt_dr_hab(s), budget);

    vt_sg_deadline = '{-1, -1};
    vt_sg_win_end  = '{-1, -1};
    lone_at        = '{-1, -1};
    vt_sg_on       = 1'b1;
    for (int w = 0; w < 16; w++) begin
      longint stop_at = vt_cycle + 4 * budget;
      int     hold = 250 + 50 * (w % 4);
      if (w % 2 == 0) g_phy[0].u_phy.request_update(hold);
      else g_phy[1].u_phy.request_update(hold);
      while (vt_cycle < stop_at) begin
        if (get_agent(0).outstanding() < 8) void'(vt_rv_read(0, 0, 4'($urandom_range(15)), 16'($urandom_range(900)), 6'($urandom_range(63)), 1));
        if (get_agent(2).outstanding() < 8) void'(vt_rv_read(2, 1, 4'($urandom_range(15)), 16'($urandom_range(900)), 6'($urandom_range(63)), 2));
        @(negedge clk);
        for (int ch = 0; ch < 2; ch++) begin
          bit ref_here = phy_cmd_valid[ch] && phy_cmd_op[5*ch+:5] == MDC_OP_REFAB;
          bit ref_there = phy_cmd_valid[1-ch] && phy_cmd_op[5*(1-ch)+:5] == MDC_OP_REFAB;
          lone_q[ch] = ref_here && !ref_there;
        end
        for (int ch = 0; ch < 2; ch++) begin
          if (!(phy_cmd_valid[ch] && phy_cmd_op[5*ch+:5] == MDC_OP_REFAB)) continue;
          refabs++;

          // The later REFAB of a split pair
          if (lone_at[1-ch] >= 0 && !lone_q[1-ch]) begin
            longint from = vt_sg_deadline[ch];
            int     wait_cycles = 0;
            if (from >= 0 && vt_sg_win_end[ch] > from) from = vt_sg_win_end[ch];
            if (from >= 0 && from <= vt_cycle) wait_cycles = int'(vt_cycle - from);
            splits++;
            if (wait_cycles > worst) worst = wait_cycles;
            $display("RESULT review_t11: channel %0d REFAB alone at cycle %0d, channel %0d REFAB at cycle %0d, %0d cycles after its deadline or window end",
                     1 - ch, lone_at[1-ch], ch, vt_cycle, wait_cycles);
            if (wait_cycles > budget)
              vt_fail($sformatf("channel %0d REFAB at cycle %0d waited %0d cycles, more than the %0d of the first all-bank row (section 12.8)",
                                ch, vt_cycle, wait_cycles, budget));
            lone_at[1-ch] = -1;
          end
          if (lone_q[ch]) lone_at[ch] = vt_cycle;
          vt_sg_deadline[ch] = -1;
        end
      end
    end
    vt_sg_on = 1'b0;
    vt_wait_idle(40000, "reads under the update windows");
    $display("RESULT review_t11: %0d REFAB, %0d split pairs, worst wait %0d cycles against %0d", refabs, splits, worst,
             budget);
    if (splits == 0) vt_fail("no split pair formed, so the wait was not checked");
    vt_finish();
  endtask

  // ==========================================================================
  // REF0.PULLIN lowered below the present pull-in debt
  // ==========================================================================
  // Idle channels pull in to -PULLIN. PULLIN is then lowered to 2 while
  // REF_EN stays 1. From that write on, no refresh may take the debt below
  // -2, which the device model checks at every REFAB with its new limit, and
  // every deadline must still be met. The channels idle, take traffic and
  // idle again, so that pull-in under the new limit is seen to resume.
  task automatic vt_test_sg_ref_pullin_reprogram();
    mdc_timing_set s = vt_ts[0];
    int            interval = int'(s.refiab * ((s.tick == 0) ? 1 : s.tick));
    int            low [2];
    int            n;
    longint        stop_at;
    vt_cfg.ctrl = 32'd1 << CTRL_REF_EN;
    vt_cfg.ref0 = 32'h0000_2088;
    vt_bring_up();
    for (int ch = 0; ch < 2; ch++) vt_dev(ch).start_refresh_check($time, 1'b0, 8, 8);

    // Pull-in to the first limit
    for (n = 0; n < 20 * interval && !(vt_mt_debt(0) <= -8 && vt_mt_debt(1) <= -8); n++) @(posedge clk);
    $display("RESULT ref_pullin_reprogram: debts %0d and %0d after %0d idle cycles", vt_mt_debt(0), vt_mt_debt(1), n);
    if (vt_mt_debt(0) > -7 || vt_mt_debt(1) > -7) vt_fail("the idle channels did not pull in to PULLIN 8");

    // New limit below the present debt
    vt_reg_wr(REG_REF0, 32'h0000_2028);
    for (int ch = 0; ch < 2; ch++) vt_dev(ch).ref_pullin = 2;
    vt_cycles(4 * interval);

    // Traffic on both channels, then idle again
    stop_at = vt_cycle + 4 * interval;
    while (vt_cycle < stop_at) begin
      vt_mt_top_up(4, 65536);
      vt_cycles(20);
    end
    vt_wait_idle(100000, "traffic after the new limit");
    low = '{0, 0};
    stop_at = vt_cycle + 8 * interval;
    while (vt_cycle < stop_at) begin
      @(negedge clk);
      for (int ch = 0; ch < 2; ch++) if (vt_mt_debt(ch) < low[ch]) low[ch] = vt_mt_debt(ch);
    end
    $display("RESULT ref_pullin_reprogram: lowest debts %0d and %0d in the last idle stretch, PULLIN 2", low[0], low[1]);
    for (int ch = 0; ch < 2; ch++)
      if (low[ch] > -1) vt_fail($sformatf("channel %0d pulled nothing in under PULLIN 2, lowest debt %0d", ch, low[ch]));
    vt_finish();
  endtask

  // ==========================================================================
  // Read progress at the all-bank progress row
  // ==========================================================================
  // The review_t11 programming (POSTPONE 2, PULLIN 1, UPD_WIN 1, one-cycle
  // ticks) with the interval at exactly the progress row of section 12.8.
  // tRCD would be lengthened where the row fell below the deadline rows, but
  // at the top set point the row (303 cycles) lies above them (254 cycles).
  // Update windows on the two channels in turn build up the debt, and each
  // burst of windows is followed by a stretch of twice G without windows.
  // While a channel holds a read and no update window is requested or open
  // on either channel, an RD must go out on it within the progress gap G of
  // section 12.8. Every stretch must keep a read queued outside the windows
  // for longer than G on each channel, so that the bound is exercised.
  localparam int VT_TP_ROUNDS  = 3;
  localparam int VT_TP_WINDOWS = 4;

  bit            vt_tp_on;
  int            vt_tp_gap;
  longint        vt_tp_last [2];
  longint        vt_tp_worst [2];
  bit            vt_tp_failed [2];
  longint        vt_tp_run [2];
  longint        vt_tp_cover [2];

  always @(negedge clk) begin
    if (vt_tp_on && rst_n)
      for (int ch = 0; ch < 2; ch++) begin
        bit read_here;
        bit exempt;
        bit queued;
        read_here = phy_cmd_valid[ch] && phy_cmd_op[5*ch+:5] == MDC_OP_RD;
        exempt    = (phy_upd_req != 2'b00) || (phy_upd_ack != 2'b00);
        queued    = !get_agent(2 * ch).idle();

        // Span with a read queued outside the windows
        if (queued && !exempt) begin
          vt_tp_run[ch]++;
          if (vt_tp_run[ch] > vt_tp_cover[ch]) vt_tp_cover[ch] = vt_tp_run[ch];
        end else vt_tp_run[ch] = 0;

        // Gap between RD commands
        if (read_here || exempt || !queued) begin
          vt_tp_last[ch] = vt_cycle;
        end else begin
          if (vt_cycle - vt_tp_last[ch] > vt_tp_worst[ch]) vt_tp_worst[ch] = vt_cycle - vt_tp_last[ch];
          if (vt_cycle - vt_tp_last[ch] > vt_tp_gap && !vt_tp_failed[ch]) begin
            vt_tp_failed[ch] = 1'b1;
            vt_fail($sformatf("channel %0d issued no RD from cycle %0d to %0d with a read queued, more than G = %0d (section 12.8)",
                              ch, vt_tp_last[ch], vt_cycle, vt_tp_gap));
          end
        end
      end
  end

  // Reads on both channels, at most 8 outstanding per port
  task automatic vt_tp_reads(longint stop_at);
    while (vt_cycle < stop_at) begin
      if (get_agent(0).outstanding() < 8) void'(vt_rv_read(0, 0, 4'($urandom_range(15)), 16'($urandom_range(900)), 6'($urandom_range(63)), 1));
      if (get_agent(2).outstanding() < 8) void'(vt_rv_read(2, 1, 4'($urandom_range(15)), 16'($urandom_range(900)), 6'($urandom_range(63)), 2));
      @(negedge clk);
    end
  endtask

  task automatic vt_test_tp_ref_tight_progress();
    mdc_timing_set s;
    int            close_out;
    int            step;
    int            interval;
    int            chain;
    int            windows = 0;
    bit     [31:0] status;
    vt_cfg.ctrl = 32'd1 << CTRL_REF_EN;
    vt_cfg.ref0 = 32'h0000_2012;
    s = vt_ts[0];
    s.tick = 1;
    vt_id_read_row_above(s, 0);

    // Progress row and gap of section 12.8
    close_out = vt_id_close_out(s);
    step      = vt_id_spacing(s);
    interval  = vt_id_read_row(s);
    chain     = ((int'(vt_cfg.ref0[3:0]) + 1) * interval + (interval - step) - 1) / (interval - step);
    vt_tp_gap = vt_id_gap(s, interval, int'(vt_cfg.ref0[3:0]));
    s.refiab  = interval;
    if (!vt_dr_ab_inside(s)) vt_fail("the progress row is outside the deadline rows of section 12.8");
    vt_bring_up();
    vt_reg_wr(REG_MAINT_WIN, 32'h0001_0101);
    for (int ch = 0; ch < 2; ch++) vt_dev(ch).start_refresh_check($time, 1'b0, 2, 1);
    vt_cycles(40);
    vt_reg_rd(REG_STATUS, status);
    if (status[STATUS_REF_UNMET_LSB+:2] != 2'b00)
      vt_fail($sformatf("STATUS.REF_UNMET %0b with the interval at the progress row", status[STATUS_REF_UNMET_LSB+:2]));
    $display("NOTE ref_tight_progress: interval %0d cycles (tRFCab %0d, close-out %0d, tRCD %0d), chain %0d, G %0d cycles",
             s.refiab, s.trfcab, close_out, s.trcd, chain, vt_tp_gap);

    vt_tp_last   = '{vt_cycle, vt_cycle};
    vt_tp_worst  = '{0, 0};
    vt_tp_failed = '{1'b0, 1'b0};
    vt_tp_run    = '{0, 0};
    vt_tp_on     = 1'b1;
    for (int round = 0; round < VT_TP_ROUNDS; round++) begin
      // Update windows in turn under reads
      for (int w = 0; w < VT_TP_WINDOWS; w++) begin
        longint stop_at = vt_cycle + 4 * interval;
        int     hold = 250 + 50 * (w % 4);
        if (w % 2 == 0) g_phy[0].u_phy.request_update(hold);
        else g_phy[1].u_phy.request_update(hold);
        while (vt_cycle < stop_at) begin
          vt_tp_reads(vt_cycle + 1);
          if (phy_upd_ack != 2'b00) windows++;
        end
      end

      // Stretch without windows
      while (phy_upd_req != 2'b00 || phy_upd_ack != 2'b00 || g_phy[0].u_phy.upd_pending || g_phy[1].u_phy.upd_pending)
        vt_tp_reads(vt_cycle + 1);
      vt_tp_cover = '{0, 0};
      vt_tp_reads(vt_cycle + 2 * longint'(vt_tp_gap));
      $display("RESULT ref_tight_progress round %0d: reads queued outside windows for %0d and %0d cycles, longest span without RD so far %0d and %0d",
               round, vt_tp_cover[0], vt_tp_cover[1], vt_tp_worst[0], vt_tp_worst[1]);
      for (int ch = 0; ch < 2; ch++)
        if (vt_tp_cover[ch] <= longint'(vt_tp_gap))
          vt_fail($sformatf("round %0d: channel %0d held a read outside the windows for only %0d cycles, so G = %0d was not exercised",
                            round, ch, vt_tp_cover[ch], vt_tp_gap));
    end

    // At most 8 reads per channel are left
    vt_wait_idle(8 * vt_tp_gap + 256, "reads after the last stretch");
    vt_tp_on = 1'b0;
    $display("RESULT ref_tight_progress: longest span without RD %0d and %0d cycles against G %0d, %0d window cycles",
             vt_tp_worst[0], vt_tp_worst[1], vt_tp_gap, windows);
    if (windows == 0) vt_fail("no update window opened, so the refresh debt was never built up");
    vt_finish();
  endtask

  // ==========================================================================
  // Test list
  // ==========================================================================
  `VT_TEST("wr_cap_zero",          400000, vt_test_sg_wr_cap_zero())
  `VT_TEST("review_t11",           300000, vt_test_sg_review_t11())
  `VT_TEST("ref_pullin_reprogram", 400000, vt_test_sg_ref_pullin_reprogram())
  `VT_TEST("ref_tight_progress",   400000, vt_test_tp_ref_tight_progress())
