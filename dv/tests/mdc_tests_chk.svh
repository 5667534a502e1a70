// ============================================================================
// mdc_tests_chk.svh : legal input near the bounds of the bound checkers
// ============================================================================

  // ==========================================================================
  // Shared monitor
  // ==========================================================================
  // Slot history, last traffic command, power-state entries and the model's
  // debt per cycle while a test arms it. In all-bank mode every PRE on the
  // slot belongs to traffic, because refresh closes banks with PREA.
  bit       vt_ck_on;
  bit [4:0] vt_ck_op      [2] [4];
  bit [3:0] vt_ck_bank    [2] [4];
  longint   vt_ck_traffic [2];
  longint   vt_ck_pde     [2];
  longint   vt_ck_sre     [2];
  longint   vt_ck_srx     [2];
  int       vt_ck_refs    [2];
  longint   vt_ck_ref_t   [2] [$];
  bit       vt_ck_debt_on;
  bit       vt_ck_gap_on;
  bit       vt_ck_pullin_arm [2];
  bit [7:0] vt_ck_pairs      [2];
  int       vt_ck_debt_at [2] [longint];

  function automatic void vt_ck_reset();
    for (int ch = 0; ch < 2; ch++) begin
      for (int i = 0; i < 4; i++) vt_ck_op[ch][i] = MDC_OP_NOP;
      vt_ck_traffic[ch] = -1;
      vt_ck_pde[ch]     = -1;
      vt_ck_sre[ch]     = -1;
      vt_ck_srx[ch]     = -1;
      vt_ck_refs[ch]    = 0;
      vt_ck_ref_t[ch].delete();
      vt_ck_debt_at[ch].delete();
      vt_ck_pullin_arm[ch] = 1'b0;
      vt_ck_pairs[ch]      = '0;
    end
  endfunction

  function automatic void vt_ck_sample();
    for (int ch = 0; ch < 2; ch++) begin
      bit [4:0] op = phy_cmd_valid[ch] ? phy_cmd_op[5*ch+:5] : MDC_OP_NOP;
      if (vt_ck_pullin_arm[ch] && vt_ck_pairs[ch] == 8'hFF) begin
        vt_ck_pullin_arm[ch]      = 1'b0;
        vt_dev(ch).ref_pullin     = 8;
        $display("NOTE channel %0d: every pair refreshed since the check restarted, pull-in check on at cycle %0d", ch,
                 vt_cycle);
      end
      for (int i = 3; i > 0; i--) begin
        vt_ck_op[ch][i]   = vt_ck_op[ch][i-1];
        vt_ck_bank[ch][i] = vt_ck_bank[ch][i-1];
      end
      vt_ck_op[ch][0]   = op;
      vt_ck_bank[ch][0] = phy_cmd_bank[4*ch+:4];
      case (op)
        MDC_OP_ACT, MDC_OP_RD, MDC_OP_WR, MDC_OP_MWR, MDC_OP_PRE: vt_ck_traffic[ch] = vt_cycle;
        MDC_OP_PDE: vt_ck_pde[ch] = vt_cycle;
        MDC_OP_SRE: vt_ck_sre[ch] = vt_cycle;
        MDC_OP_SRX: vt_ck_srx[ch] = vt_cycle;
        MDC_OP_REFAB, MDC_OP_REFPB: begin
          vt_ck_refs[ch]++;
          vt_ck_ref_t[ch].push_back(vt_cycle);
          if (op == MDC_OP_REFPB) vt_ck_pairs[ch][vt_ck_bank[ch][0][2:0]] = 1'b1;
        end
        default: ;
      endcase
      if (vt_ck_debt_on) vt_ck_debt_at[ch][vt_cycle] = vt_mt_debt(ch);
    end
    if (vt_ck_gap_on) vt_ck_gap_sample();
  endfunction

  always @(posedge clk) if (rst_n && vt_ck_on) vt_ck_sample();

  function automatic longint vt_ck_last_ref(int ch);
    return (vt_ck_ref_t[ch].size() == 0) ? -1 : vt_ck_ref_t[ch][$];
  endfunction

  function automatic int vt_ck_max(int a, int b);
    return (a > b) ? a : b;
  endfunction

  // Refresh interval of the active set in cycles (section 12.8, E of 4)
  function automatic int vt_ck_interval(mdc_timing_set s, bit per_bank);
    return int'(per_bank ? s.refipb : s.refiab) * ((s.tick == 0) ? 1 : int'(s.tick));
  endfunction

  // Close-out C of section 12.8
  // Read STATUS.REF_UNMET of both channels
  task automatic vt_ck_ref_unmet(output bit [1:0] flags);
    bit [31:0] status;
    vt_reg_rd(REG_STATUS, status);
    flags = status[STATUS_REF_UNMET_LSB+:2];
  endtask

  // ==========================================================================
  // Switch window lengthened by a late clock manager
  // ==========================================================================
  // The clock manager may answer clkm_req as late as it likes (sections 4.6
  // and 17). A switch whose window outlasts SWITCH_WIN may miss a deadline
  // (section 12.4), and the debt it leaves is paid under the normal rules.
  // The device model's deadline check runs until the window has lasted its
  // programmed length, is off from there, and restarts on each channel in
  // the first cycle in which that channel's debt is below POSTPONE again. In
  // all-bank mode that cycle follows a REFAB, so every bank has just been
  // refreshed when the check restarts. While the debt stays above POSTPONE
  // every refresh is at its deadline, so REFAB commands follow each other
  // within S of section 12.8, and the debt must come back below POSTPONE
  // within that pace. A headroom refresh before the window closes the banks
  // with a PREA of its own, so the window opens with the last PREA before
  // the first MRW of the switch, and every refresh from there until the swap
  // is inside it.
  localparam int VT_CK_LATE_ACK = 4000;

  task automatic vt_test_ck_clkm_late_ack();
    int     postpone = 8;
    int     n;
    int     debt_swap    [2];
    longint opened;
    longint window_end;
    longint resumed      [2];
    vt_cfg.ctrl = vt_fw_bit(CTRL_REF_EN);
    vt_fw_start(0);
    vt_ck_reset();
    vt_ck_on = 1'b1;
    vt_fw_traffic_start();
    vt_cycles(1500);
    vt_fw_switch(3);
    vt_cycles(2000);

    n = vt_fw_count;
    u_clkm.late_delay = VT_CK_LATE_ACK;
    fork
      vt_fw_switch(0, 400000);
      begin
        mdc_timing_set s = vt_ts[3];
        while (!(vt_fw_count == n + 1 && vt_fw_mrw_n[0] > 0 && vt_fw_mrw_n[1] > 0)) @(posedge clk);
        opened     = (vt_fw_prea_t[0] < vt_fw_prea_t[1]) ? vt_fw_prea_t[0] : vt_fw_prea_t[1];
        window_end = vt_ck_max(int'(vt_fw_prea_t[0]), int'(vt_fw_prea_t[1])) + 1 * vt_ck_interval(s, 1'b0);
        $display("NOTE switch %0d: PREA at cycles %0d and %0d, SWITCH_WIN 1 ends at cycle %0d", n, vt_fw_prea_t[0],
                 vt_fw_prea_t[1], window_end);
        while (vt_cycle < window_end && vt_fw_swap[n] < 0) @(posedge clk);
        if (vt_fw_swap[n] >= 0) vt_fail($sformatf("switch %0d ended within SWITCH_WIN, the window was not late", n));
        for (int ch = 0; ch < 2; ch++)
          vt_dev(ch).stop_refresh_check("switch window longer than SWITCH_WIN (section 12.4)");
        while (vt_fw_swap[n] < 0) @(posedge clk);
        for (int ch = 0; ch < 2; ch++) begin
          int in_window = 0;
          debt_swap[ch] = vt_mt_debt(ch);
          resumed[ch]   = -1;
          foreach (vt_ck_ref_t[ch][i]) if (vt_ck_ref_t[ch][i] > opened && vt_ck_ref_t[ch][i] < vt_fw_swap[n]) in_window++;
          if (in_window != 0)
            vt_fail($sformatf("channel %0d: %0d refreshes inside the switch window from cycle %0d (section 12.4)", ch,
                              in_window, opened));
        end
        $display("RESULT clkm_late_ack: clock manager answered after %0d cycles, window of %0d cycles from the PREA, debt %0d and %0d at the swap, POSTPONE %0d",
                 u_clkm.delays[$], vt_fw_swap[n] - vt_fw_prea_t[0], debt_swap[0], debt_swap[1], postpone);
        if (u_clkm.delays[$] < VT_CK_LATE_ACK) vt_fail("the clock manager did not answer late");
        while (resumed[0] < 0 || resumed[1] < 0) begin
          @(posedge clk);
          for (int ch = 0; ch < 2; ch++)
            if (resumed[ch] < 0 && vt_mt_debt(ch) < postpone) begin
              resumed[ch] = vt_cycle;
              vt_dev(ch).start_refresh_check($time, 1'b0, postpone, 8);
            end
          if (vt_cycle - vt_fw_swap[n] > 200000) break;
        end
      end
    join

    // Pace of the repayment
    begin
      mdc_timing_set s = vt_ts[0];
      int            big_s = int'(s.trfcab) + vt_id_close_out(s) + 8;
      int            l = vt_ck_interval(s, 1'b0);
      for (int ch = 0; ch < 2; ch++) begin
        int need = debt_swap[ch] - postpone + 1;
        int refs = need + 2 + (need * big_s) / (l - big_s);
        int bound = int'(s.tfc) + refs * big_s;
        if (need < 1) vt_fail($sformatf("channel %0d: debt %0d at the swap never passed POSTPONE %0d", ch,
                                        debt_swap[ch], postpone));
        if (resumed[ch] < 0) vt_fail($sformatf("channel %0d: the debt never came back below POSTPONE", ch));
        else begin
          $display("RESULT clkm_late_ack channel %0d: debt below POSTPONE %0d cycles after the swap, bound %0d (S %0d, L %0d)",
                   ch, resumed[ch] - vt_fw_swap[n], bound, big_s, l);
          if (resumed[ch] - vt_fw_swap[n] > longint'(bound))
            vt_fail($sformatf("channel %0d: debt %0d took %0d cycles to come below POSTPONE, bound %0d", ch,
                              debt_swap[ch], resumed[ch] - vt_fw_swap[n], bound));
        end
      end
      vt_cycles(3 * l);
    end
    vt_fw_traffic_stop();
    vt_wait_idle(400000, "traffic after the switches");
    vt_fw_summary(2);
    vt_finish();
  endtask

  // ==========================================================================
  // Debt left by programming outside the condition
  // ==========================================================================
  // Per-bank refresh with POSTPONE 1. Set point 0 is outside the condition
  // of section 12.8 through its close-out (tWRA_ACT 90 against L = 90),
  // which the open page policy never uses, so the engine keeps its pace
  // there. Set point 3 is inside, with the same L of 90 cycles and REFPB
  // commands at most one per 54 cycles. Each switch from 0 to 3 has a late
  // clock manager, so the debt is above POSTPONE at the swap. After
  // REF_UNMET falls the debt is paid under the normal rules, and the limits
  // of section 12.6 hold again from the first cycle in which the debt is
  // below POSTPONE. The device model's check is off at set point 0, from
  // the last MRW of each switch to it, and restarts at that cycle with every
  // bank counted as refreshed then. The engine counts bank ages in dues, and
  // a due at set point 0 comes every 150 ns, so a pair can reach its age
  // deadline soon after the swap and its refresh may then take the debt
  // below -PULLIN (section 12.2). The model cannot see that age after the
  // restart, so its pull-in check comes on only once every pair of the
  // channel has been refreshed since then. The late answer (1,200 to 1,800
  // cycles at set point 0) leaves at least 13 dues in the window.
  task automatic vt_test_ck_ref_unmet_tail();
    int        postpone = 1;
    int        rounds = 5;
    int        tails = 0;
    bit [1:0]  flags;
    vt_ts[0].refipb   = 3;
    vt_ts[0].twraact  = 90;
    vt_ts[3].refipb   = 18;
    vt_ts[3].tpbr2pbr = 54;
    vt_cfg.ctrl = vt_fw_bit(CTRL_REF_EN) | vt_fw_bit(CTRL_REF_PB);
    vt_cfg.ref0 = {16'd0, 8'd32, 4'd8, 4'(postpone)};
    vt_fw_start(0);
    vt_reg_wr(REG_MAINT_WIN, {8'd0, 8'd1, 8'd1, 8'd2});
    vt_ck_reset();
    vt_ck_on = 1'b1;
    for (int n = 0; n < 40; n++) vt_ck_ref_unmet(flags);
    if (flags != 2'b11) vt_fail($sformatf("STATUS.REF_UNMET %b at set point 0, outside the condition", flags));
    for (int ch = 0; ch < 2; ch++)
      vt_dev(ch).stop_refresh_check("STATUS.REF_UNMET is 1 at set point 0 (section 12.8)");
    vt_fw_traffic_start();

    for (int r = 0; r < rounds; r++) begin
      int     n = vt_fw_count;
      int     debt_swap [2];
      longint fell = -1;
      longint resumed   [2];
      int     refs_then [2];
      vt_cycles(1500 + int'($urandom_range(300)));
      u_clkm.late_delay = 1200 + $urandom_range(600);
      fork
        vt_fw_switch(3);
        begin
          while (!(vt_fw_count == n + 1 && vt_fw_swap[n] >= 0)) @(posedge clk);
          for (int ch = 0; ch < 2; ch++) begin
            debt_swap[ch] = vt_mt_debt(ch);
            resumed[ch]   = -1;
          end
          while (fell < 0 && vt_cycle - vt_fw_swap[n] < 200) begin
            vt_ck_ref_unmet(flags);
            if (flags == 2'b00) fell = vt_cycle;
          end
          while ((resumed[0] < 0 || resumed[1] < 0) && vt_cycle - vt_fw_swap[n] < 20000) begin
            @(posedge clk);
            for (int ch = 0; ch < 2; ch++)
              if (resumed[ch] < 0 && fell >= 0 && vt_mt_debt(ch) < postpone) begin
                resumed[ch] = vt_cycle;
                vt_dev(ch).start_refresh_check($time, 1'b1, postpone, -1);
                vt_ck_pairs[ch]      = '0;
                vt_ck_pullin_arm[ch] = 1'b1;
              end
          end
        end
      join

      // REF_UNMET falls within 30 cycles of the swap, read over APB
      begin
        mdc_timing_set s = vt_ts[3];
        int            l = vt_ck_interval(s, 1'b1);
        int            pace = vt_ck_max(int'(s.tpbr2pbr), int'(s.twraact)) + 8;
        $display("RESULT ref_unmet_tail round %0d: debt %0d and %0d at the swap, REF_UNMET fell by cycle %0d after it, debt below POSTPONE at %0d and %0d",
                 r, debt_swap[0], debt_swap[1], fell - vt_fw_swap[n], resumed[0] - vt_fw_swap[n],
                 resumed[1] - vt_fw_swap[n]);
        if (fell < 0 || fell - vt_fw_swap[n] > 30 + 12)
          vt_fail($sformatf("round %0d: STATUS.REF_UNMET did not fall within 30 cycles of the swap", r));
        for (int ch = 0; ch < 2; ch++) begin
          int bound = int'(s.tfc) + 42 + (vt_ck_max(debt_swap[ch], 0) + 2) * pace * l / (l - pace);
          if (debt_swap[ch] > postpone) tails++;
          if (resumed[ch] < 0 || resumed[ch] - vt_fw_swap[n] > longint'(bound))
            vt_fail($sformatf("round %0d channel %0d: debt %0d at the swap not below POSTPONE within %0d cycles", r,
                              ch, debt_swap[ch], bound));
          refs_then[ch] = vt_ck_refs[ch];
        end

        // Refreshes go on at set point 3 with the check running
        vt_cycles(20 * l);
        for (int ch = 0; ch < 2; ch++) begin
          $display("RESULT ref_unmet_tail round %0d channel %0d: %0d REFPB in the next 20 intervals", r, ch,
                   vt_ck_refs[ch] - refs_then[ch]);
          if (vt_ck_refs[ch] - refs_then[ch] < 20 - (postpone + 8) - 1)
            vt_fail($sformatf("round %0d channel %0d: only %0d REFPB in 20 intervals", r, ch,
                              vt_ck_refs[ch] - refs_then[ch]));
        end
      end

      // Back to set point 0, outside again. The device model takes the set of
      // the target at the PHY handshake, and from there bank ages that were
      // legal at set point 3 are measured against the intervals of set point
      // 0, which carries no deadline guarantee. The check therefore runs
      // through the window up to the last MRW of the switch and is off from
      // there.
      n = vt_fw_count;
      fork
        vt_fw_switch(0);
        begin
          while (!(vt_fw_count == n + 1 && vt_fw_prea[0] > 0 && vt_fw_prea[1] > 0 &&
                   vt_fw_mrw_exp[0].size() == 0 && vt_fw_mrw_exp[1].size() == 0))
            @(posedge clk);
          for (int ch = 0; ch < 2; ch++)
            vt_dev(ch).stop_refresh_check("switch to set point 0, outside the condition (section 12.8)");
          while (vt_fw_swap[n] < 0) @(posedge clk);
          do vt_ck_ref_unmet(flags); while (flags != 2'b11 && vt_cycle - vt_fw_swap[n] < 200);
          if (flags != 2'b11) vt_fail($sformatf("round %0d: STATUS.REF_UNMET %b back at set point 0", r, flags));
        end
      join
    end
    $display("RESULT ref_unmet_tail: %0d of %0d channel rounds with the debt above POSTPONE at the swap", tails,
             2 * rounds);
    if (tails < rounds) vt_fail($sformatf("only %0d channel rounds left a debt above POSTPONE", tails));
    vt_fw_traffic_stop();
    vt_wait_idle(400000, "traffic after the switches");
    vt_fw_summary(2 * rounds);
    vt_finish();
  endtask

  // ==========================================================================
  // STARVE lowered under a queued write
  // ==========================================================================
  // A read stream and a write stream keep one row of a bank open under the
  // open page policy. A lone write to another row of that bank is then never
  // the head of its bank before its starvation limit, because in either
  // direction a row hit of that direction is queued (section 11.1). Short
  // batches keep the streams turning (section 11.3). The write waits for
  // longer than the service bound at the new STARVE, and TXQ_CFG is then
  // written with a lower STARVE. For an entry queued across the write, T of
  // section 11.6 uses the larger of the two values. Refresh, calibration and
  // power states are off, so w and W are 0. k is taken from the stream
  // entries that were accepted before the write and had not completed 604
  // cycles after it, which covers every older entry still queued at either
  // limit.
  bit         vt_ck_stream_on;
  bit  [3:0]  vt_ck_wr_bank;
  bit  [15:0] vt_ck_wr_row;
  bit  [5:0]  vt_ck_wr_col;
  bit         vt_ck_wr_armed;
  longint     vt_ck_wr_aw;
  longint     vt_ck_wr_t;

  always @(posedge clk)
    if (rst_n && vt_ck_wr_armed) begin
      if (axi0_awvalid && axi0_awready && vt_ck_wr_aw < 0) vt_ck_wr_aw = vt_cycle;
      if (phy_cmd_valid[0] && mdc_dev_model::is_wr(phy_cmd_op[4:0]) && phy_cmd_bank[3:0] == vt_ck_wr_bank &&
          phy_cmd_row[15:0] == vt_ck_wr_row && phy_cmd_col[5:0] == vt_ck_wr_col && vt_ck_wr_t < 0)
        vt_ck_wr_t = vt_cycle;
    end

  // Reads to columns 0 to 31 and writes to columns 32 to 63 of one row, so
  // that no stream entry depends on another
  task automatic vt_ck_stream(bit [15:0] row);
    mdc_addr_map  map = get_ref().map;
    mdc_axi_agent a = get_agent(1);
    int           i = 0;
    int           j = 0;
    while (vt_ck_stream_on) begin
      if (a.ar_q.size() + a.rd_out.size() < 16) begin
        void'(a.read(6'(i % 16), 32'(map.encode(0, 4'(3), row, 6'(i % 32))), 0));
        i++;
      end
      if (a.aw_q.size() + a.wr_out.size() < 12) begin
        void'(a.write(6'(j % 16), 32'(map.encode(0, 4'(3), row, 6'(32 + j % 32))), 0));
        j++;
      end
      vt_cycles(2);
    end
  endtask

  task automatic vt_test_ck_starve_rewrite();
    int          old_starve = 2417;
    int          new_starve = 604;
    int          checked = 0;
    mdc_addr_map map;
    vt_cfg.txq_cfg = {16'(old_starve), 16'h2004};
    vt_cfg.sched0  = 32'h1004_3F3F;
    vt_cfg.sched1  = 32'h0000_0200;
    vt_bring_up();
    map = get_ref().map;
    for (int r = 0; r < 2; r++) begin
      mdc_axi_txn    w;
      mdc_axi_txn    older [$];
      mdc_axi_agent  stream = get_agent(1);
      mdc_timing_set s = vt_ts[0];
      int            bmax = int'(vt_cfg.sched0[29:24]);
      int            u;
      int            k = 0;
      int            bound;
      longint        rewrite;
      u = bmax * vt_ck_max(int'(s.tccdl), int'(s.ca_col)) + vt_ck_max(int'(s.twtrl), int'(s.trtw)) + int'(s.tras) +
          vt_ck_max(int'(s.trtp), int'(s.twtp)) + int'(s.trppb) + int'(s.trcd);
      vt_ck_stream_on = 1'b1;
      fork
        vt_ck_stream(16'(10 + r));
      join_none
      vt_cycles(300);
      vt_ck_wr_bank  = 4'(3);
      vt_ck_wr_row   = 16'(300 + r);
      vt_ck_wr_col   = 6'(5 + r);
      vt_ck_wr_aw    = -1;
      vt_ck_wr_t     = -1;
      vt_ck_wr_armed = 1'b1;
      w = get_agent(0).write(6'(r), 32'(map.encode(0, vt_ck_wr_bank, vt_ck_wr_row, vt_ck_wr_col)), 0);
      while (vt_ck_wr_aw < 0) @(posedge clk);
      foreach (stream.rd_out[i]) older.push_back(stream.rd_out[i]);
      foreach (stream.ar_q[i]) older.push_back(stream.ar_q[i]);
      foreach (stream.wr_out[i]) older.push_back(stream.wr_out[i]);
      foreach (stream.aw_q[i]) older.push_back(stream.aw_q[i]);
      vt_cycles(new_starve);
      foreach (older[i]) if (!older[i].done) k++;
      while (vt_cycle < vt_ck_wr_aw + 1200) @(posedge clk);
      if (vt_ck_wr_t >= 0)
        vt_fail($sformatf("round %0d: the write issued %0d cycles after its AW, before STARVE was lowered", r,
                          vt_ck_wr_t - vt_ck_wr_aw));
      rewrite = vt_cycle;
      vt_reg_wr(REG_TXQ_CFG, {16'(new_starve), 16'h2004});
      for (int n = 0; n < 40000 && vt_ck_wr_t < 0; n++) @(posedge clk);
      bound = vt_ck_max(old_starve, new_starve) + (1 + k) * u + 64;
      $display("RESULT starve_rewrite round %0d: write queued at cycle %0d, STARVE %0d to %0d at cycle %0d, WR at cycle %0d, %0d cycles after the AW, bound T %0d (U %0d, k %0d)",
               r, vt_ck_wr_aw, old_starve, new_starve, rewrite, vt_ck_wr_t, vt_ck_wr_t - vt_ck_wr_aw, bound, u, k);
      if (vt_ck_wr_t < 0) vt_fail($sformatf("round %0d: the write never issued", r));
      else if (vt_ck_wr_t - vt_ck_wr_aw > longint'(bound))
        vt_fail($sformatf("round %0d: the write waited %0d cycles, bound %0d (section 11.6)", r,
                          vt_ck_wr_t - vt_ck_wr_aw, bound));
      else checked++;
      if (rewrite - vt_ck_wr_aw <= longint'(new_starve + u + 64))
        vt_fail($sformatf("round %0d: STARVE was lowered after %0d cycles, within the bound of the new value", r,
                          rewrite - vt_ck_wr_aw));
      vt_ck_wr_armed  = 1'b0;
      vt_ck_stream_on = 1'b0;
      vt_wait_idle(100000, "read stream");
      void'(get_agent(0).read(6'(r), 32'(map.encode(0, vt_ck_wr_bank, vt_ck_wr_row, vt_ck_wr_col)), 0));
      vt_wait_idle(20000, "read back");
      vt_reg_wr(REG_TXQ_CFG, {16'(old_starve), 16'h2004});
    end
    if (checked != 2) vt_fail($sformatf("%0d of 2 writes checked against the bound", checked));
    vt_finish();
  endtask

  // ==========================================================================
  // Per-bank refresh with one empty slot before its REFPB
  // ==========================================================================
  // tPPD 1 and tRPpb 2 let PRE, PRE, an empty slot and the REFPB of a pair
  // with both rows open go out on consecutive cycles. The two PREs of the
  // refresh engine are two cycles apart (section 5.4), so the PRE at t+1 is
  // a traffic PRE to the other bank of the pair, for work that arrived after
  // the pair was chosen. Random single-chunk traffic with short gaps leaves
  // rows open in idle pairs and sends new work to a pair at random moments.
  // A case is counted where the pair had no chunk at the ports older than 11
  // cycles at the first PRE, so nothing of it was queued when the pair was
  // chosen (section 12.3), and a late case where work for the pair was
  // accepted in the 11 cycles before that PRE. The pair choice and the
  // rounds are checked by the per-bank monitor of the refresh tests.
  localparam int VT_CK_QUIET = 11;

  int vt_ck_gap_cases [2];
  int vt_ck_gap_late  [2];
  int vt_ck_patterns  [2];

  function automatic void vt_ck_gap_sample();
    for (int ch = 0; ch < 2; ch++)
      if (vt_ck_op[ch][0] == MDC_OP_REFPB && vt_ck_op[ch][1] == MDC_OP_NOP && vt_ck_op[ch][2] == MDC_OP_PRE &&
          vt_ck_op[ch][3] == MDC_OP_PRE) begin
        bit [2:0] pair = vt_ck_bank[ch][0][2:0];
        longint   t = vt_cycle - 3;
        bit       quiet = 1'b1;
        bit       late = 1'b0;
        if (vt_ck_bank[ch][2][2:0] != pair || vt_ck_bank[ch][3][2:0] != pair ||
            vt_ck_bank[ch][2][3] == vt_ck_bank[ch][3][3])
          continue;
        vt_ck_patterns[ch]++;
        for (int h = 0; h < 2; h++) begin
          int b = 8 * h + int'(pair);
          for (int i = 0; i < vt_pb_accept[ch][b].size(); i++) begin
            longint at = vt_pb_accept[ch][b][i];
            if (at <= t - VT_CK_QUIET) quiet = 1'b0;
            else if (at <= t) late = 1'b1;
          end
        end
        if (!quiet) continue;
        vt_ck_gap_cases[ch]++;
        if (late) begin
          vt_ck_gap_late[ch]++;
          $display("NOTE pair_quiet_gap channel %0d: PRE at cycle %0d and %0d, REFPB of pair %0d at %0d, work for the pair accepted just before",
                   ch, t, t + 1, pair, t + 3);
        end
      end
  endfunction

  task automatic vt_ck_gap_traffic(int p, int ch, int gap);
    mdc_addr_map map = get_ref().map;
    while (vt_ck_stream_on) begin
      if (get_agent(p).outstanding() < 4) begin
        bit [3:0]  bank = 4'($urandom_range(15));
        bit [15:0] row = 16'(100 + 8 * int'(bank) + int'($urandom_range(1)));
        bit [31:0] addr = 32'(map.encode(ch, bank, row, 6'($urandom_range(63))));
        if (pct_hit(30)) void'(get_agent(p).write(6'($urandom_range(7)), addr, 0));
        else void'(get_agent(p).read(6'($urandom_range(7)), addr, 0));
      end
      vt_cycles(1 + int'($urandom_range(gap)));
    end
  endtask

  // No self-refresh runs here, so tXSR is shortened to keep the interval of
  // 90 cycles inside the self-refresh row of section 12.8
  localparam int VT_CK_GAP_TXSR = 120;

  task automatic vt_test_ck_pair_quiet_gap();
    int cycles_run = 60000;
    vt_ts[0].tppd    = 1;
    vt_ts[0].trppb   = 2;
    vt_ts[0].trc     = vt_ts[0].tras + 2;
    vt_ts[0].trdaact = vt_ts[0].trtp + 2;
    vt_ts[0].twraact = vt_ts[0].twtp + 2;
    vt_ts[0].refipb  = 3;
    vt_ts[0].txsr    = VT_CK_GAP_TXSR;
    vt_cfg.ctrl = vt_fw_bit(CTRL_REF_PB);
    vt_bring_up();
    vt_cfg.ctrl = vt_fw_bit(CTRL_REF_EN) | vt_fw_bit(CTRL_REF_PB);
    for (int ch = 0; ch < 2; ch++) vt_dev(ch).start_refresh_check($time, 1'b1, 8, 8);
    vt_pb_reset();
    vt_pb_on = 1'b1;
    vt_ck_reset();
    vt_ck_on     = 1'b1;
    vt_ck_gap_on = 1'b1;
    vt_reg_wr(REG_CTRL, vt_cfg.ctrl | vt_fw_bit(CTRL_SKIP_INIT));
    vt_ck_stream_on = 1'b1;
    fork
      vt_ck_gap_traffic(0, 0, 16);
      vt_ck_gap_traffic(1, 1, 16);
      vt_ck_gap_traffic(3, 0, 24);
      vt_ck_gap_traffic(3, 1, 24);
    join_none
    vt_cycles(cycles_run);
    vt_ck_stream_on = 1'b0;
    vt_wait_idle(100000, "traffic");
    for (int ch = 0; ch < 2; ch++)
      $display("RESULT pair_quiet_gap channel %0d: %0d REFPB, %0d with PRE, PRE, an empty slot and REFPB, %0d of them on a pair without queued work, %0d with work arriving at the first PRE",
               ch, vt_pb_refpb[ch], vt_ck_patterns[ch], vt_ck_gap_cases[ch], vt_ck_gap_late[ch]);
    if (vt_ck_gap_cases[0] + vt_ck_gap_cases[1] < 10)
      vt_fail($sformatf("only %0d refreshes of a quiet pair with an empty slot before the REFPB",
                        vt_ck_gap_cases[0] + vt_ck_gap_cases[1]));
    if (vt_ck_gap_late[0] + vt_ck_gap_late[1] < 1) vt_fail("no case with work arriving at the first PRE");
    vt_pb_on = 1'b0;
    vt_finish();
  endtask

  // ==========================================================================
  // Power-down after the pull-ins that follow a self-refresh exit
  // ==========================================================================
  // Reset REF0 (POSTPONE 8, PULLIN 8, IDLE 32) at the top set point. Each
  // round lets both channels enter self-refresh, clears CTRL.SR_EN and sends
  // one read to one channel or to both. The debt restarts at 0 at SRX, so
  // once the idle time passes IDLE the engine pulls in refreshes until the
  // debt is at -PULLIN, and the channel must then be in power-down. With
  // IDLE below PD_IDLE and the debt above -PULLIN when the idle time reaches
  // PD_IDLE, the entry bound of section 15.2 does not apply. The bound is
  // checked in any case where its conditions held in every cycle in which
  // the idle time can reach PD_IDLE.
  //
  // The pull-in closes the bank of the read with a PREA of the engine, which
  // ends the idle state of section 12.2, so its REFAB waits for another
  // REF0.IDLE cycles. At PD_IDLE 40 the threshold falls inside that wait, and
  // the channel may enter power-down with the pull-ins owed and leave it for
  // them. At PD_IDLE 128 the threshold comes after the first REFAB. Each
  // later pull-in is requested well inside tRFCab of the REFAB before it, so
  // an entry started in between ends before its PDE (section 15), and the
  // first PDE after the read must follow the pull-ins. It then comes past
  // PD_IDLE + W_PD, and those cases are counted.
  localparam bit [15:0] VT_CK_SR_IDLE   = 16'd300;
  localparam int        VT_CK_PD_EARLY  = 40;
  localparam int        VT_CK_PD_LATE   = 128;
  localparam int        VT_CK_PD_ROUNDS = 6;

  task automatic vt_test_ck_pde_after_pullin();
    mdc_timing_set s = vt_ts[0];
    mdc_addr_map   map;
    int            pullin = int'(vt_cfg.ref0[7:4]);
    int            ref_idle = int'(vt_cfg.ref0[15:8]);
    int            d = vt_ck_max(int'(s.rdly + s.rwin), int'(s.wdly)) + 2;
    int            f = int'(s.trpab + s.trfcab) + vt_id_close_out(s) + 8;
    int            w_pd = d + int'(s.trpab) + 2 * f + 16;
    int            pd_idles [VT_CK_PD_ROUNDS] = '{VT_CK_PD_LATE, VT_CK_PD_LATE, VT_CK_PD_LATE, VT_CK_PD_EARLY,
                                                   VT_CK_PD_EARLY, VT_CK_PD_EARLY};
    bit [1:0]      targets  [VT_CK_PD_ROUNDS] = '{2'b01, 2'b10, 2'b11, 2'b01, 2'b10, 2'b11};
    int            expected = 0;
    int            reached = 0;
    int            owed = 0;
    int            bounds = 0;
    vt_cfg.ctrl = vt_fw_bit(CTRL_REF_EN);
    vt_fw_start(vt_fw_bit(CTRL_PD_EN) | vt_fw_bit(CTRL_SR_EN));
    map = get_ref().map;
    vt_ck_reset();
    vt_ck_on = 1'b1;

    for (int r = 0; r < VT_CK_PD_ROUNDS; r++) begin
      int     pd_idle = pd_idles[r];
      longint sent;
      longint first_pde [2];
      longint done_t    [2];
      int     done_debt [2];
      bit     done      [2];

      // Traffic, then self-refresh on both channels
      vt_reg_wr(REG_PWR0, {VT_CK_SR_IDLE, 16'(pd_idle)});
      vt_fw_ctrl[CTRL_SR_EN] = 1'b1;
      vt_reg_wr(REG_CTRL, vt_fw_ctrl);
      for (int p = 0; p < 4; p++)
        for (int i = 0; i < 6; i++) void'(vt_random_txn(p, pct_hit(50), 32'h0C00_0000, 16384, 7, 4));
      vt_wait_idle(100000, "traffic before self-refresh");
      for (int n = 0; n < 40000 && !(vt_ck_sre[0] > vt_ck_traffic[0] && vt_ck_sre[1] > vt_ck_traffic[1]); n++)
        @(posedge clk);
      if (!(vt_ck_sre[0] > vt_ck_traffic[0] && vt_ck_sre[1] > vt_ck_traffic[1])) begin
        vt_fail($sformatf("round %0d: self-refresh not entered", r));
        continue;
      end

      // One read with SR_EN cleared
      vt_fw_ctrl[CTRL_SR_EN] = 1'b0;
      vt_reg_wr(REG_CTRL, vt_fw_ctrl);
      for (int ch = 0; ch < 2; ch++) begin
        vt_ck_debt_at[ch].delete();
        first_pde[ch] = -1;
        done_t[ch]    = -1;
        done[ch]      = !targets[r][ch];
      end
      vt_ck_debt_on = 1'b1;
      sent          = vt_cycle;
      for (int ch = 0; ch < 2; ch++)
        if (targets[r][ch])
          void'(get_agent(ch).read(6'(1), 32'(map.encode(ch, 4'(2), 16'(50 + r), 6'($urandom_range(63)))), 0));
      vt_wait_idle(20000, $sformatf("read of round %0d", r));

      // Power-down with the debt at -PULLIN
      for (int n = 0; n < 20000 && !(done[0] && done[1]); n++) begin
        @(posedge clk);
        for (int ch = 0; ch < 2; ch++)
          if (!done[ch] && vt_ck_traffic[ch] > sent && vt_ck_pde[ch] > vt_ck_traffic[ch]) begin
            if (first_pde[ch] < 0) first_pde[ch] = vt_ck_pde[ch];
            if (vt_mt_debt(ch) <= -pullin && vt_ck_pde[ch] > vt_ck_last_ref(ch)) begin
              done[ch]      = 1'b1;
              done_t[ch]    = vt_cycle;
              done_debt[ch] = vt_mt_debt(ch);
            end
          end
      end
      vt_ck_debt_on = 1'b0;

      for (int ch = 0; ch < 2; ch++) begin
        longint c = vt_ck_traffic[ch];
        longint srx = vt_ck_srx[ch];
        longint pde = vt_ck_pde[ch];
        bit     holds = 1'b1;
        int     refs = 0;
        int     debt_pde;
        if (!targets[r][ch]) continue;
        if (srx < sent || c < sent) begin
          vt_fail($sformatf("round %0d: channel %0d did not leave self-refresh for the read", r, ch));
          continue;
        end
        if (!done[ch]) begin
          vt_fail($sformatf("round %0d: channel %0d was not in power-down with the debt at -PULLIN within 20000 cycles (sections 12.2 and 15)",
                            r, ch));
          continue;
        end
        foreach (vt_ck_ref_t[ch][i]) if (vt_ck_ref_t[ch][i] > srx && vt_ck_ref_t[ch][i] < pde) refs++;

        // A due of some phase hypotheses of the device model can fall in the
        // tick of the PDE, so the debt at PDE is the lowest it reads from the
        // PDE to the end of the wait, a span without refresh
        debt_pde = done_debt[ch];
        for (longint x = pde; x <= done_t[ch]; x++)
          if (vt_ck_debt_at[ch].exists(x) && vt_ck_debt_at[ch][x] < debt_pde) debt_pde = vt_ck_debt_at[ch][x];
        for (longint x = c + pd_idle; x <= c + d + pd_idle + 4; x++) begin
          int debt = vt_ck_debt_at[ch].exists(x) ? vt_ck_debt_at[ch][x] : 1;
          if (debt > 0 || (ref_idle < pd_idle && debt != -pullin)) holds = 1'b0;
        end
        $display("RESULT pde_after_pullin round %0d channel %0d: PD_IDLE %0d, last traffic command at cycle %0d, first PDE %0d cycles later, PDE after %0d refreshes since SRX %0d cycles later with the debt at %0d, bound %0d (%s)",
                 r, ch, pd_idle, c, first_pde[ch] - c, refs, pde - c, debt_pde, pd_idle + w_pd,
                 holds ? "applies" : "conditions not met");

        // Bound where its conditions held
        if (holds) begin
          bounds++;
          if (first_pde[ch] - c > longint'(pd_idle + w_pd))
            vt_fail($sformatf("round %0d: channel %0d PDE %0d cycles after its last traffic command, bound %0d (section 15.2)",
                              r, ch, first_pde[ch] - c, pd_idle + w_pd));
        end

        // Pull-ins ahead of the PDE
        if (refs < pullin || debt_pde != -pullin)
          vt_fail($sformatf("round %0d: channel %0d entered power-down after %0d refreshes since SRX with the debt at %0d, PULLIN %0d",
                            r, ch, refs, debt_pde, pullin));
        if (first_pde[ch] < pde) owed++;
        if (pd_idle == VT_CK_PD_LATE) begin
          expected++;
          if (first_pde[ch] < pde)
            vt_fail($sformatf("round %0d: channel %0d entered power-down at cycle %0d with refreshes still to pull in (sections 12.2 and 15)",
                              r, ch, first_pde[ch]));
          else if (!holds && pde - c > longint'(pd_idle + w_pd)) reached++;
        end
      end
    end

    $display("RESULT pde_after_pullin: PDE after the pull-ins and past PD_IDLE + W_PD in %0d of %0d cases at PD_IDLE %0d, %0d entries with pull-ins owed, entry bound applied %0d times",
             reached, expected, VT_CK_PD_LATE, owed, bounds);
    if (expected == 0 || reached != expected)
      vt_fail($sformatf("%0d of %0d cases entered power-down after the pull-ins and past the bound", reached, expected));
    vt_finish();
  endtask

  `VT_TEST("clkm_late_ack",    600000, vt_test_ck_clkm_late_ack())
  `VT_TEST("ref_unmet_tail",   600000, vt_test_ck_ref_unmet_tail())
  `VT_TEST("starve_rewrite",   200000, vt_test_ck_starve_rewrite())
  `VT_TEST("pair_quiet_gap",   300000, vt_test_ck_pair_quiet_gap())
  `VT_TEST("pde_after_pullin", 300000, vt_test_ck_pde_after_pullin())
