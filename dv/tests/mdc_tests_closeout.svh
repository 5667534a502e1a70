// ============================================================================
// mdc_tests_closeout.svh : all-bank refresh close-out under traffic
// ============================================================================

  // ==========================================================================
  // Close-out bounds
  // ==========================================================================
  // C of the progress condition (section 12.8) counts the close-out Cab of
  // the channel, once more for a joining channel, and the registered join.
  function automatic int vt_cw_cab(mdc_timing_set s);
    return vt_dr_wait(s) + int'(s.tppd) + vt_dr_precharge(s);
  endfunction

  function automatic int vt_cw_bound(mdc_timing_set s);
    return 2 * vt_cw_cab(s) + 8;
  endfunction

  // A close-out that adds tRPab to tRAS, tRTP and tWTP but not to tRDA_ACT
  // or tWRA_ACT. A write with auto-precharge while another bank is open
  // holds the PREA for tWRA_ACT and the REFAB for tRPab after it, which
  // goes past this figure. Every round must reach that case.
  function automatic int vt_cw_split(mdc_timing_set s);
    int c = vt_id_max(vt_id_max(int'(s.tras), int'(s.trtp)), int'(s.twtp)) + int'(s.trpab);
    return vt_id_max(c, vt_id_max(int'(s.trdaact), int'(s.twraact)));
  endfunction

  // MAINT_WIN is 0 in this test, so every window asks for one refresh of
  // headroom (section 12.4)
  localparam int VT_CW_WINDOW = 1;

  function automatic bit vt_cw_ref_inside(mdc_timing_set s, int postpone, int pullin);
    return vt_dr_ab_inside(s) && VT_CW_WINDOW <= postpone + pullin && VT_CW_WINDOW <= postpone;
  endfunction

  // All-bank progress row for reads and writes, and the row of the limits
  function automatic int vt_cw_prog_row(mdc_timing_set s);
    return vt_cw_bound(s) + vt_id_first_column(s) + 2 * vt_id_row_cycle(s) + 20;
  endfunction

  function automatic bit vt_cw_prog_inside(mdc_timing_set s);
    bit limits = vt_cfg.txq_cfg[31:16] != 0 && vt_cfg.sched0[21:16] != 0 && vt_cfg.sched0[29:24] != 0;
    return limits && vt_dr_ab_interval(s) >= vt_cw_prog_row(s);
  endfunction

  // ==========================================================================
  // Close-out monitor
  // ==========================================================================
  // Sampled at the falling edge, after the device model has taken the dues
  // and the command of the rising edge. A close-out runs from the last ACT,
  // RD, WR, MWR or PRE of the channel to its REFAB. In all-bank mode the
  // refresh closes banks with PREA only, so every PRE is traffic. A REFAB
  // with no traffic command since the previous one has no close-out, and
  // neither has one whose channel ran out of work at the ports after its
  // last traffic command, because an idle channel is free to refresh late.
  //
  // Dues come from the device model's hypotheses of the tick phase. A
  // refresh counts as at its deadline when the hypothesis with the fewest
  // dues has the debt or the age of the banks at POSTPONE (1 at POSTPONE 0),
  // and its due is placed where that hypothesis counts it, the latest
  // placement. A REFAB that goes out more than C + 8 cycles after that is
  // late in every placement. A due that falls within tRFCab of the previous
  // REFAB in its earliest placement waits for that tRFCab, which C does not
  // count, so it is reported and not checked.
  localparam int VT_CW_ROUNDS = 3;
  localparam int VT_CW_NOTES  = 3;
  localparam int VT_CW_FAILS  = 10;

  bit         vt_cw_on;
  int         vt_cw_round;
  int         vt_cw_postpone;
  int         vt_cw_limit;
  int         vt_cw_short;
  int         vt_cw_rfc;
  int         vt_cw_shown;
  mdc_dev_cmd vt_cw_seen         [2];
  longint     vt_cw_traffic_at   [2];
  bit   [4:0] vt_cw_traffic_op   [2];
  bit   [3:0] vt_cw_traffic_bank [2];
  bit         vt_cw_traffic_ap   [2];
  bit         vt_cw_traffic_open [2];
  longint     vt_cw_prea_at      [2];
  longint     vt_cw_refab_at     [2];
  longint     vt_cw_idle_at      [2];
  longint     vt_cw_dues         [2];
  longint     vt_cw_dues_refab   [2];
  longint     vt_cw_forced_at    [2];
  longint     vt_cw_forced_early [2];
  longint     vt_cw_early        [2] [$];

  // Counts per round and channel
  int         vt_cw_refabs     [VT_CW_ROUNDS] [2];
  int         vt_cw_measured   [VT_CW_ROUNDS] [2];
  int         vt_cw_no_traffic [VT_CW_ROUNDS] [2];
  int         vt_cw_idle       [VT_CW_ROUNDS] [2];
  int         vt_cw_longest    [VT_CW_ROUNDS] [2];
  longint     vt_cw_longest_at [VT_CW_ROUNDS] [2];
  int         vt_cw_beyond     [VT_CW_ROUNDS] [2];
  int         vt_cw_cases      [VT_CW_ROUNDS] [2];
  int         vt_cw_over       [VT_CW_ROUNDS] [2];
  int         vt_cw_forced     [VT_CW_ROUNDS] [2];
  int         vt_cw_checked    [VT_CW_ROUNDS] [2];
  int         vt_cw_in_rfc     [VT_CW_ROUNDS] [2];
  int         vt_cw_due_max    [VT_CW_ROUNDS] [2];
  int         vt_cw_late       [VT_CW_ROUNDS] [2];
  int         vt_cw_spread     [VT_CW_ROUNDS] [2];

  function automatic void vt_cw_reset(int round);
    vt_cw_round = round;
    vt_cw_shown = 0;
    for (int ch = 0; ch < 2; ch++) begin
      mdc_dev_model d = vt_dev(ch);
      vt_cw_seen[ch]         = d.last_cmd;
      vt_cw_traffic_at[ch]   = -1;
      vt_cw_traffic_op[ch]   = MDC_OP_NOP;
      vt_cw_traffic_bank[ch] = '0;
      vt_cw_traffic_ap[ch]   = 1'b0;
      vt_cw_traffic_open[ch] = 1'b0;
      vt_cw_prea_at[ch]      = -1;
      vt_cw_refab_at[ch]     = vt_cycle;
      vt_cw_idle_at[ch]      = vt_cycle;
      vt_cw_dues[ch]         = d.ref_due;
      vt_cw_dues_refab[ch]   = d.ref_due;
      vt_cw_forced_at[ch]    = -1;
      vt_cw_forced_early[ch] = -1;
      vt_cw_early[ch].delete();
      while (longint'(vt_cw_early[ch].size()) < d.ref_due) vt_cw_early[ch].push_back(vt_cycle);
      vt_cw_refabs[round][ch]     = 0;
      vt_cw_measured[round][ch]   = 0;
      vt_cw_no_traffic[round][ch] = 0;
      vt_cw_idle[round][ch]       = 0;
      vt_cw_longest[round][ch]    = 0;
      vt_cw_longest_at[round][ch] = -1;
      vt_cw_beyond[round][ch]     = 0;
      vt_cw_cases[round][ch]      = 0;
      vt_cw_over[round][ch]       = 0;
      vt_cw_forced[round][ch]     = 0;
      vt_cw_checked[round][ch]    = 0;
      vt_cw_in_rfc[round][ch]     = 0;
      vt_cw_due_max[round][ch]    = 0;
      vt_cw_late[round][ch]       = 0;
      vt_cw_spread[round][ch]     = 0;
    end
  endfunction

  function automatic void vt_cw_fail(string msg);
    if (vt_cw_shown < VT_CW_FAILS) vt_fail(msg);
    else vt_failures++;
    vt_cw_shown++;
  endfunction

  // Work of each channel still outstanding at the ports
  function automatic bit [1:0] vt_cw_busy();
    mdc_addr_map map = get_ref().map;
    bit   [ 1:0] busy = 2'b00;
    int          ch;
    bit   [ 3:0] bank;
    bit   [15:0] row;
    bit   [ 5:0] col;
    for (int p = 0; p < MDC_NUM_PORTS; p++) begin
      mdc_axi_agent a = get_agent(p);
      foreach (a.aw_q[i]) if (map.decode(longint'(a.aw_q[i].addr), ch, bank, row, col)) busy[ch] = 1'b1;
      foreach (a.ar_q[i]) if (map.decode(longint'(a.ar_q[i].addr), ch, bank, row, col)) busy[ch] = 1'b1;
      foreach (a.wr_out[i]) if (map.decode(longint'(a.wr_out[i].addr), ch, bank, row, col)) busy[ch] = 1'b1;
      foreach (a.rd_out[i]) if (map.decode(longint'(a.rd_out[i].addr), ch, bank, row, col)) busy[ch] = 1'b1;
    end
    return busy;
  endfunction

  function automatic bit vt_cw_is_write(bit [4:0] op);
    return op == MDC_OP_WR || op == MDC_OP_MWR;
  endfunction

  function automatic bit vt_cw_paired(int ch);
    mdc_dev_cmd mine = vt_dev(ch).last_cmd;
    mdc_dev_cmd other = vt_dev(1 - ch).last_cmd;
    return other != null && other.op == MDC_OP_REFAB && other.t == mine.t;
  endfunction

  // --------------------------------------------------------------------------
  // REFAB of the last rising edge
  // --------------------------------------------------------------------------
  function automatic void vt_cw_refab_seen(int ch);
    mdc_dev_model d = vt_dev(ch);
    int           r = vt_cw_round;
    longint       close_out = vt_cycle - vt_cw_traffic_at[ch];
    bit           forced = vt_cw_forced_at[ch] >= 0;
    bit           wra = vt_cw_is_write(vt_cw_traffic_op[ch]) && vt_cw_traffic_ap[ch] && vt_cw_traffic_open[ch];
    string        joined = "alone";
    string        deadline = "not at a deadline";
    string        precharge = "";
    string        others = "";
    string        what;
    vt_cw_refabs[r][ch]++;

    // Close-out from the last traffic command
    if (vt_cw_paired(ch)) joined = "both channels";
    if (forced) deadline = "at its deadline";
    if (vt_cw_traffic_ap[ch]) precharge = " with auto-precharge";
    if (vt_cw_traffic_open[ch]) others = " with another bank open";
    what = $sformatf("POSTPONE %0d channel %0d REFAB at cycle %0d (%s, %s), %0d cycles after %s%s to bank %0d at cycle %0d%s, PREA at cycle %0d",
                     vt_cw_postpone, ch, vt_cycle, joined, deadline, close_out,
                     mdc_dev_model::op_name(vt_cw_traffic_op[ch]), precharge, vt_cw_traffic_bank[ch],
                     vt_cw_traffic_at[ch], others, vt_cw_prea_at[ch]);
    if (vt_cw_traffic_at[ch] <= vt_cw_refab_at[ch]) vt_cw_no_traffic[r][ch]++;
    else if (vt_cw_idle_at[ch] >= vt_cw_traffic_at[ch]) vt_cw_idle[r][ch]++;
    else begin
      vt_cw_measured[r][ch]++;
      if (close_out > longint'(vt_cw_longest[r][ch])) begin
        vt_cw_longest[r][ch]    = int'(close_out);
        vt_cw_longest_at[r][ch] = vt_cycle;
      end
      if (close_out > longint'(vt_cw_short)) begin
        vt_cw_beyond[r][ch]++;
        if (wra) begin
          vt_cw_cases[r][ch]++;
          if (vt_cw_cases[r][ch] <= VT_CW_NOTES) $display("NOTE %s %s", vt_name, what);
        end
      end
      if (close_out > longint'(vt_cw_limit)) begin
        vt_cw_over[r][ch]++;
        vt_cw_fail($sformatf("%s, close-out longer than C = %0d cycles (section 12.8)", what, vt_cw_limit));
      end
    end

    // Refresh at its deadline against its due
    if (forced) begin
      longint after_due = vt_cycle - vt_cw_forced_at[ch];
      vt_cw_forced[r][ch]++;
      if (vt_cw_forced_at[ch] - vt_cw_forced_early[ch] > longint'(vt_cw_spread[r][ch]))
        vt_cw_spread[r][ch] = int'(vt_cw_forced_at[ch] - vt_cw_forced_early[ch]);
      if (vt_cw_refab_at[ch] + longint'(vt_cw_rfc) > vt_cw_forced_early[ch]) vt_cw_in_rfc[r][ch]++;
      else begin
        vt_cw_checked[r][ch]++;
        if (after_due > longint'(vt_cw_due_max[r][ch])) vt_cw_due_max[r][ch] = int'(after_due);
        if (after_due > longint'(vt_cw_limit) + 8) begin
          vt_cw_late[r][ch]++;
          vt_cw_fail($sformatf("%s, %0d cycles after its due at cycle %0d (at the latest), more than C + 8 = %0d cycles (section 12.8)",
                               what, after_due, vt_cw_forced_at[ch], vt_cw_limit + 8));
        end
      end
    end

    // The REFAB pays the dues before this edge
    vt_cw_refab_at[ch]   = vt_cycle;
    vt_cw_dues_refab[ch] = vt_cw_dues[ch];
    if (vt_cw_dues[ch] - d.ref_issued < longint'(vt_id_max(vt_cw_postpone, 1))) begin
      vt_cw_forced_at[ch]    = -1;
      vt_cw_forced_early[ch] = -1;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Due counted at the last rising edge
  // --------------------------------------------------------------------------
  function automatic void vt_cw_due_seen(int ch);
    mdc_dev_model d = vt_dev(ch);
    longint       level = longint'(vt_id_max(vt_cw_postpone, 1));
    longint       debt = d.ref_due - d.ref_issued;
    longint       age = d.ref_due - vt_cw_dues_refab[ch];
    if (vt_cw_forced_at[ch] < 0 && (debt >= level || age >= level)) begin
      vt_cw_forced_at[ch]    = vt_cycle;
      vt_cw_forced_early[ch] = vt_cw_early[ch][d.ref_due-1];
    end
  endfunction

  function automatic void vt_cw_sample(int ch, bit busy);
    mdc_dev_model d = vt_dev(ch);
    longint       most = d.ref_due;
    bit           refab = 1'b0;

    if (!busy) vt_cw_idle_at[ch] = vt_cycle;

    // Command
    if (d.last_cmd != null && d.last_cmd != vt_cw_seen[ch]) begin
      mdc_dev_cmd c = d.last_cmd;
      vt_cw_seen[ch] = c;
      case (c.op)
        MDC_OP_ACT, MDC_OP_PRE, MDC_OP_RD, MDC_OP_WR, MDC_OP_MWR: begin
          vt_cw_traffic_at[ch]   = vt_cycle;
          vt_cw_traffic_op[ch]   = c.op;
          vt_cw_traffic_bank[ch] = c.bank;
          vt_cw_traffic_ap[ch]   = c.ap;
          vt_cw_traffic_open[ch] = 1'b0;
          foreach (d.bank_open[b]) if (d.bank_open[b] && b != int'(c.bank)) vt_cw_traffic_open[ch] = 1'b1;
        end
        MDC_OP_PREA:  vt_cw_prea_at[ch] = vt_cycle;
        MDC_OP_REFAB: refab = 1'b1;
        default: ;
      endcase
    end
    if (refab) vt_cw_refab_seen(ch);

    // Dues, earliest and latest placement
    foreach (d.trackers[i]) if (d.trackers[i].dues > most) most = d.trackers[i].dues;
    while (longint'(vt_cw_early[ch].size()) < most) vt_cw_early[ch].push_back(vt_cycle);
    if (d.ref_due > vt_cw_dues[ch]) begin
      vt_cw_dues[ch] = d.ref_due;
      vt_cw_due_seen(ch);
    end
  endfunction

  always @(negedge clk) begin
    if (vt_cw_on && rst_n) begin
      automatic bit [1:0] busy = vt_cw_busy();
      for (int ch = 0; ch < 2; ch++) vt_cw_sample(ch, busy[ch]);
    end
  end

  // ==========================================================================
  // Rounds
  // ==========================================================================
  // REF0 takes a new POSTPONE while the engine is off, and the device models
  // restart their dues with the engine (section 12.1).
  localparam int VT_CW_DEPTH  = 10;
  localparam int VT_CW_CYCLES = 40000;
  localparam int VT_CW_PULLIN = 2;
  localparam int VT_CW_IDLE   = 32;

  task automatic vt_cw_run(int round, int postpone, int length);
    mdc_timing_set s = vt_ts[0];
    bit            ref_met = vt_cw_ref_inside(s, postpone, VT_CW_PULLIN);
    bit            prog = vt_cw_prog_inside(s);
    longint        stop_at;
    int            cases = 0;

    // Refresh on
    vt_cw_postpone = postpone;
    vt_cfg.ref0    = {16'd0, 8'(VT_CW_IDLE), 4'(VT_CW_PULLIN), 4'(postpone)};
    vt_reg_wr(REG_REF0, vt_cfg.ref0);
    vt_cfg.ctrl = vt_id_bit(CTRL_REF_EN);
    vt_id_arm_refresh_check(1'b0, postpone, VT_CW_PULLIN);
    vt_reg_wr(REG_CTRL, vt_cfg.ctrl | vt_id_bit(CTRL_SKIP_INIT));
    vt_cycles(30);
    vt_id_expect_status(prog ? 2'b00 : 2'b11, ref_met ? 2'b00 : 2'b11, $sformatf("POSTPONE %0d", postpone));
    if (!ref_met)
      for (int ch = 0; ch < 2; ch++)
        vt_dev(ch).stop_refresh_check($sformatf("STATUS.REF_UNMET reads 1 at POSTPONE %0d (section 12.8)", postpone));

    // Traffic
    vt_cw_reset(round);
    vt_cw_on = 1'b1;
    stop_at  = vt_cycle + longint'(length);
    while (vt_cycle < stop_at) begin
      vt_ad_top_up(VT_CW_DEPTH);
      vt_cycles(4);
    end
    vt_wait_idle(200000, $sformatf("traffic at POSTPONE %0d", postpone));
    vt_cw_on = 1'b0;

    // Round results
    for (int ch = 0; ch < 2; ch++) begin
      $display("RESULT %s POSTPONE %0d channel %0d: %0d REFAB, %0d close-outs measured (%0d with no traffic since the previous REFAB, %0d after idle time), longest %0d cycles at cycle %0d against C %0d",
               vt_name, postpone, ch, vt_cw_refabs[round][ch], vt_cw_measured[round][ch],
               vt_cw_no_traffic[round][ch], vt_cw_idle[round][ch], vt_cw_longest[round][ch],
               vt_cw_longest_at[round][ch], vt_cw_limit);
      $display("RESULT %s POSTPONE %0d channel %0d: %0d close-outs beyond %0d cycles, %0d of them after a write with auto-precharge while another bank was open",
               vt_name, postpone, ch, vt_cw_beyond[round][ch], vt_cw_short, vt_cw_cases[round][ch]);
      $display("RESULT %s POSTPONE %0d channel %0d: %0d REFAB at a deadline, %0d checked against C + 8 = %0d cycles after the due, longest %0d, %0d with the due inside tRFCab of the previous REFAB, due placements up to %0d cycles apart",
               vt_name, postpone, ch, vt_cw_forced[round][ch], vt_cw_checked[round][ch], vt_cw_limit + 8,
               vt_cw_due_max[round][ch], vt_cw_in_rfc[round][ch], vt_cw_spread[round][ch]);
      cases += vt_cw_cases[round][ch];
      if (vt_cw_over[round][ch] != 0)
        vt_fail($sformatf("POSTPONE %0d channel %0d: %0d close-outs longer than C = %0d cycles", postpone, ch,
                          vt_cw_over[round][ch], vt_cw_limit));
      if (vt_cw_late[round][ch] != 0)
        vt_fail($sformatf("POSTPONE %0d channel %0d: %0d REFAB at a deadline more than C + 8 = %0d cycles after the due",
                          postpone, ch, vt_cw_late[round][ch], vt_cw_limit + 8));
      if (vt_cw_measured[round][ch] == 0)
        vt_fail($sformatf("POSTPONE %0d channel %0d: no close-out was measured", postpone, ch));
      if (vt_cw_checked[round][ch] == 0)
        vt_fail($sformatf("POSTPONE %0d channel %0d: no REFAB at a deadline was checked against its due", postpone,
                          ch));
    end
    if (cases == 0)
      vt_fail($sformatf("POSTPONE %0d: no close-out beyond %0d cycles after a write with auto-precharge while another bank was open",
                        postpone, vt_cw_short));

    // Refresh off
    if (ref_met) for (int ch = 0; ch < 2; ch++) vt_dev(ch).stop_refresh_check("end of the round");
    vt_cfg.ctrl = '0;
    vt_reg_wr(REG_CTRL, vt_id_bit(CTRL_SKIP_INIT));
    vt_cycles(100);
  endtask

  // ==========================================================================
  // Close-out after a write with auto-precharge
  // ==========================================================================
  // The top set point with the closed page policy, POSTPONE 0, 1 and 2 in
  // turn, PULLIN 2, IDLE 32 and MAINT_WIN at 0. Every port keeps ten reads
  // and writes outstanding to eight rows of every bank of both channels. A
  // refresh at its deadline then often finds its last traffic command to be
  // a write with auto-precharge while other banks are still open, so its
  // PREA waits for tWRA_ACT and its REFAB for tRPab after that. At POSTPONE 0
  // the programming is below the all-bank window row and STATUS.REF_UNMET
  // reads 1, so the device models do not check deadlines in that round.
  task automatic vt_test_co_wra();
    mdc_timing_set s = vt_ts[0];
    int            postpones[VT_CW_ROUNDS] = '{0, 1, 2};
    int            length = VT_CW_CYCLES;
    vt_cw_limit = vt_cw_bound(s);
    vt_cw_short = vt_cw_split(s);
    vt_cw_rfc   = int'(s.trfcab);
    $display("NOTE %s: C %0d cycles (Cab %0d from M %0d, tPPD %0d and tRPab %0d), C + 8 %0d, close-out without tRPab after the auto-precharge wait %0d, tRFCab %0d, L %0d, progress row %0d",
             vt_name, vt_cw_limit, vt_cw_cab(s), vt_dr_wait(s), s.tppd, vt_dr_precharge(s), vt_cw_limit + 8,
             vt_cw_short, vt_cw_rfc, vt_dr_ab_interval(s), vt_cw_prog_row(s));
    $display("NOTE %s: %0d cycles of traffic per round", vt_name, length);

    vt_cfg.ctrl   = '0;
    vt_cfg.sched1 = {vt_cfg.sched1[31:2], 2'd1};
    vt_cfg.ref0   = {16'd0, 8'(VT_CW_IDLE), 4'(VT_CW_PULLIN), 4'(postpones[0])};
    vt_bring_up();
    vt_reg_wr(REG_MAINT_WIN, 32'd0);

    foreach (postpones[r]) vt_cw_run(r, postpones[r], length);

    foreach (postpones[r])
      $display("RESULT %s summary POSTPONE %0d: longest close-out %0d and %0d cycles on channels 0 and 1 against C %0d, %0d beyond %0d after a write with auto-precharge while another bank was open",
               vt_name, postpones[r], vt_cw_longest[r][0], vt_cw_longest[r][1], vt_cw_limit,
               vt_cw_cases[r][0] + vt_cw_cases[r][1], vt_cw_short);
    vt_finish();
  endtask

  // ==========================================================================
  // Test list
  // ==========================================================================
  `VT_TEST("ab_closeout_wra", 600000, vt_test_co_wra())
