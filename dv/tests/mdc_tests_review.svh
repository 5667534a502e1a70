// ============================================================================
// mdc_tests_review.svh : maintenance, power and switch timing cases
// ============================================================================

  // ==========================================================================
  // Command log at the ports
  // ==========================================================================
  // Commands, read beats and AR handshakes are logged at the rising edge that
  // samples them, so every time below is the cycle of the event at the pins.
  // The device model has checked a command by the next falling edge, which
  // gives its first legal cycle and the rule that bound it.
  typedef struct {
    longint   at;
    bit [4:0] op;
    bit [3:0] bank;
    bit       ap;
    longint   first;
    string    rule;
  } vt_rv_cmd_t;

  bit         vt_rv_on;
  vt_rv_cmd_t vt_rv_log     [2][$];
  int         vt_rv_pend    [2];
  mdc_dev_cmd vt_rv_seen    [2];
  longint     vt_rv_rd_beat [2];
  longint     vt_rv_ar      [MDC_NUM_PORTS][$];

  always @(posedge clk) begin
    if (vt_rv_on && rst_n) begin
      for (int ch = 0; ch < 2; ch++) begin
        if (phy_cmd_valid[ch]) begin
          vt_rv_cmd_t c;
          c.at    = vt_cycle;
          c.op    = phy_cmd_op[5*ch+:5];
          c.bank  = phy_cmd_bank[4*ch+:4];
          c.ap    = phy_cmd_ap[ch];
          c.first = vt_cycle;
          c.rule  = "none";
          vt_rv_log[ch].push_back(c);
          vt_rv_pend[ch] = vt_rv_log[ch].size() - 1;
        end
        if (phy_rd_valid[ch]) vt_rv_rd_beat[ch] = vt_cycle;
      end
      if (axi0_arvalid && axi0_arready) vt_rv_ar[0].push_back(vt_cycle);
      if (axi1_arvalid && axi1_arready) vt_rv_ar[1].push_back(vt_cycle);
      if (axi2_arvalid && axi2_arready) vt_rv_ar[2].push_back(vt_cycle);
      if (axi3_arvalid && axi3_arready) vt_rv_ar[3].push_back(vt_cycle);
    end
  end

  always @(negedge clk) begin
    if (vt_rv_on && rst_n) begin
      for (int ch = 0; ch < 2; ch++) begin
        mdc_dev_model d;
        vt_rv_cmd_t   c;
        d = vt_dev(ch);
        if (vt_rv_pend[ch] >= 0 && d.last_cmd != null && d.last_cmd != vt_rv_seen[ch]) begin
          c       = vt_rv_log[ch][vt_rv_pend[ch]];
          c.first = c.at + (d.last_first_cyc - d.last_cmd.cyc);
          c.rule  = d.last_rule;
          vt_rv_log[ch][vt_rv_pend[ch]] = c;
          vt_rv_pend[ch] = -1;
        end
        vt_rv_seen[ch] = d.last_cmd;
      end
    end
  end

  task automatic vt_rv_start();
    for (int ch = 0; ch < 2; ch++) begin
      vt_rv_log[ch].delete();
      vt_rv_pend[ch]    = -1;
      vt_rv_seen[ch]    = vt_dev(ch).last_cmd;
      vt_rv_rd_beat[ch] = -1;
    end
    for (int p = 0; p < MDC_NUM_PORTS; p++) vt_rv_ar[p].delete();
    @(negedge clk);
    vt_rv_on = 1'b1;
  endtask

  // Cycles a command went out after its first legal cycle. A cycle taken by
  // the command before it on the channel is not counted.
  function automatic longint vt_rv_late(int ch, int i);
    vt_rv_cmd_t c = vt_rv_log[ch][i];
    longint     legal = c.first;
    if (i > 0 && legal <= vt_rv_log[ch][i-1].at) legal = vt_rv_log[ch][i-1].at + 1;
    return c.at - legal;
  endfunction

  function automatic string vt_rv_text(int ch, int i);
    vt_rv_cmd_t c = vt_rv_log[ch][i];
    return $sformatf("ch%0d %s bank %0d cycle %0d (first legal %0d, bound by %s)", ch, mdc_dev_model::op_name(c.op),
                     c.bank, c.at, c.first, c.rule);
  endfunction

  // Index of the first command of a kind at or after a cycle, or -1
  function automatic int vt_rv_find(int ch, bit [4:0] op, longint from);
    foreach (vt_rv_log[ch][i]) if (vt_rv_log[ch][i].at >= from && vt_rv_log[ch][i].op == op) return i;
    return -1;
  endfunction

  function automatic int vt_rv_count(int ch, bit [4:0] op, longint from, longint upto);
    int n = 0;
    foreach (vt_rv_log[ch][i])
      if (vt_rv_log[ch][i].at >= from && vt_rv_log[ch][i].at < upto && vt_rv_log[ch][i].op == op) n++;
    return n;
  endfunction

  task automatic vt_rv_wait_op(int ch, bit [4:0] op, longint from, int limit, output int index);
    index = -1;
    for (int n = 0; n <= limit && index < 0; n++) begin
      @(posedge clk);
      index = vt_rv_find(ch, op, from);
    end
    if (index < 0) begin
      vt_fail($sformatf("no %s on channel %0d within %0d cycles of cycle %0d", mdc_dev_model::op_name(op), ch, limit,
                        from));
      $fatal(1, "%s: command not seen", vt_name);
    end
    @(negedge clk);
  endtask

  // One-chunk read of a channel address on port 0 or 1
  function automatic mdc_axi_txn vt_rv_read(int p, int ch, bit [3:0] bank, bit [15:0] row, bit [5:0] col, int id);
    bit [31:0] addr = 32'(get_ref().map.encode(ch, bank, row, col));
    return get_agent(p).read(6'(id), addr, (32 / PORT_BYTES[p]) - 1);
  endfunction

  function automatic mdc_axi_txn vt_rv_write(int p, int ch, bit [3:0] bank, bit [15:0] row, bit [5:0] col, int id);
    bit [31:0] addr = 32'(get_ref().map.encode(ch, bank, row, col));
    return get_agent(p).write(6'(id), addr, (32 / PORT_BYTES[p]) - 1);
  endfunction

  task automatic vt_rv_ctrl(bit [31:0] enables);
    vt_reg_wr(REG_CTRL, vt_cfg.ctrl | (32'd1 << CTRL_SKIP_INIT) | enables);
  endtask

  // REF0 is programmed at bring-up, before CTRL.REF_EN, so that no refresh
  // runs under other limits first.
  function automatic void vt_rv_refresh_check(bit per_bank);
    for (int ch = 0; ch < 2; ch++) vt_dev(ch).start_refresh_check($time, per_bank, int'(vt_cfg.ref0[3:0]));
  endfunction

  localparam bit [31:0] VT_RV_SCHED1_OPEN   = 32'h0000_0200;
  localparam bit [31:0] VT_RV_SCHED1_CLOSED = 32'h0000_0201;
  localparam bit [31:0] VT_RV_PWR1_FREE     = 32'hFFFF_FFFF;

  // ==========================================================================
  // ACT after ACT with tRRD and CAACT programmed at 1
  // ==========================================================================
  // Eight reads to closed banks are queued while a pulled-in REFAB holds the
  // channel for tRFCab. With tRRD, CAACT and tFAW imposing nothing beyond one
  // command per cycle, the ACTs have consecutive first legal cycles, and the
  // slot term of the timing engine must not hold any of them (Interface
  // Specification, section 5.2 and 5.4).
  task automatic vt_test_rv_act_one();
    bit [3:0] banks [3][8] = '{'{0, 1, 2, 3, 4, 5, 6, 7}, '{8, 9, 10, 11, 12, 13, 14, 15},
                               '{0, 4, 8, 12, 1, 5, 9, 13}};
    int       late = 0;
    int       checked = 0;
    vt_ts[0].trrd   = 1;
    vt_ts[0].ca_act = 1;
    vt_ts[0].tfaw   = 4;
    vt_cfg.ctrl     = 32'd1 << CTRL_REF_EN;
    vt_cfg.ref0     = 32'h0000_08F8;
    vt_bring_up();
    vt_rv_refresh_check(1'b0);
    vt_knobs(1, 0, 100, 100);
    vt_rv_start();

    for (int round = 0; round < 6; round++) begin
      int         ch = round % 2;
      int         refab;
      int         acts[$];
      longint     mark = vt_cycle;
      vt_rv_wait_op(ch, MDC_OP_REFAB, mark, 20000, refab);
      for (int i = 0; i < 8; i++) void'(vt_rv_read(1, ch, banks[round % 3][i], 16'(100 + round), 6'(i), i));
      vt_wait_idle(20000, "reads queued behind the REFAB");
      vt_cycles(20);
      foreach (vt_rv_log[ch][i]) if (i > refab && vt_rv_log[ch][i].op == MDC_OP_ACT) acts.push_back(i);
      if (acts.size() != 8) vt_fail($sformatf("round %0d: %0d ACTs on channel %0d, 8 expected", round, acts.size(), ch));
      if (acts.size() > 0 && vt_rv_log[ch][acts[0]].at < vt_rv_log[ch][refab].at + longint'(vt_ts[0].trfcab))
        vt_fail($sformatf("round %0d: first ACT before tRFCab", round));
      foreach (acts[k]) begin
        longint l = vt_rv_late(ch, acts[k]);
        if (k == 0) continue;
        checked++;
        $display("RESULT act_one round %0d ACT %0d: %s, %0d cycles late", round, k, vt_rv_text(ch, acts[k]), l);
        if (l != 0) begin
          late++;
          vt_fail($sformatf("round %0d: %s went out %0d cycles after its first legal cycle", round,
                            vt_rv_text(ch, acts[k]), l));
        end
      end
    end
    $display("RESULT review_act_one: %0d ACTs checked, %0d late", checked, late);
    if (checked == 0) vt_fail("no ACT pair was checked");
    vt_finish();
  endtask

  // ==========================================================================
  // Mode-register writes of a switch with tMRW and CAMR programmed at 1
  // ==========================================================================
  // Each MRW goes out on the earliest cycle that meets the timing rules of
  // its channel, but two commands of the sequencer on one channel are at
  // least two cycles apart (Interface Specification, section 13.1, step 7).
  // With tMRW and CAMR at 1 the MRWs are therefore exactly two cycles apart.
  // The switch carries a full table of 16 entries under traffic.
  task automatic vt_test_rv_mrw_one();
    bit [31:0]   status;
    longint      accept;
    int unsigned gap;
    vt_ts[0].tmrw  = 1;
    vt_ts[0].ca_mr = 1;
    for (int sp = 1; sp < MDC_NUM_FSP; sp++) begin
      vt_ts[sp].mr_count = 16;
      for (int i = 0; i < 16; i++) begin
        vt_ts[sp].mr_addr[i] = 8'(32 + i);
        vt_ts[sp].mr_op[i]   = 8'(16 * sp + i);
      end
    end
    gap = mdc_dev_model::max2(mdc_dev_model::max2(vt_ts[0].tmrw, mdc_dev_model::ca_cycles(MDC_OP_MRW, vt_ts[0])), 2);
    vt_bring_up();
    vt_rv_start();
    vt_fw_traffic_start();
    vt_cycles(400);
    accept       = vt_cycle;
    vt_sc_expect = 1'b1;
    vt_reg_wr(REG_FSP_SWITCH, 32'd1);
    vt_sc_check("switch to set point 1");
    for (int n = 0; n < 2000; n++) begin
      vt_reg_rd(REG_STATUS, status);
      if (!status[STATUS_SWITCH_BUSY]) break;
    end
    if (status[STATUS_SWITCH_BUSY] || status[STATUS_ACTIVE_FSP_LSB+:2] != 2'd1)
      vt_fail($sformatf("the switch to set point 1 did not finish (STATUS %08h)", status));
    for (int ch = 0; ch < 2; ch++) begin
      longint mrw[$];
      foreach (vt_rv_log[ch][i]) if (vt_rv_log[ch][i].at > accept && vt_rv_log[ch][i].op == MDC_OP_MRW)
        mrw.push_back(vt_rv_log[ch][i].at);
      if (mrw.size() != 18) vt_fail($sformatf("channel %0d: %0d MRW in the switch, 18 expected", ch, mrw.size()));
      for (int i = 1; i < mrw.size(); i++)
        if (mrw[i] - mrw[i-1] != longint'(gap))
          vt_fail($sformatf("channel %0d: MRW %0d at cycle %0d, %0d cycles after the one before, %0d expected", ch, i,
                            mrw[i], mrw[i] - mrw[i-1], gap));
      $display("RESULT mrw_one channel %0d: %0d MRW, from cycle %0d to %0d, spacing %0d expected", ch, mrw.size(),
               (mrw.size() > 0) ? mrw[0] : -1, (mrw.size() > 0) ? mrw[$] : -1, gap);
      if (vt_dev(ch).check_mr_table(vt_ts[1], "after the switch") != 0)
        vt_fail($sformatf("channel %0d: device FSP does not hold the committed table", ch));
    end
    vt_fw_traffic_stop();
    vt_wait_idle(200000, "traffic after the switch");
    vt_finish();
  endtask

  // ==========================================================================
  // Forced per-bank refresh against row misses and auto-precharge
  // ==========================================================================
  // POSTPONE at 1 and no pull-in bring every REFPB to its deadline under
  // traffic that opens rows in every bank, first with the open page policy
  // (the refresh precharges rows itself) and then with the closed one (every
  // column command closes its row). The device model checks bank state,
  // tRFCpb to the pair, tpbR2act and the refresh deadlines.
  task automatic vt_rv_random_chunks(int count, int rows);
    for (int i = 0; i < count; i++) begin
      int ch = int'($urandom_range(1));
      if (pct_hit(30)) void'(vt_rv_write(0, ch, 4'($urandom_range(15)), 16'($urandom_range(rows - 1)),
                                         6'($urandom_range(63)), i % 8));
      else void'(vt_rv_read(1, ch, 4'($urandom_range(15)), 16'($urandom_range(rows - 1)), 6'($urandom_range(63)),
                            i % 16));
    end
  endtask

  task automatic vt_test_rv_refpb_traffic();
    int     refs [2];
    longint start;
    vt_cfg.ctrl = (32'd1 << CTRL_REF_EN) | (32'd1 << CTRL_REF_PB);
    vt_cfg.ref0 = 32'h0000_FF01;
    vt_bring_up();
    vt_rv_refresh_check(1'b1);
    vt_knobs(0, 0, 100, 100);
    vt_knobs(1, 0, 100, 100);
    vt_rv_start();
    start = vt_cycle;
    for (int phase = 0; phase < 2; phase++) begin
      longint t0 = vt_cycle;
      vt_reg_wr(REG_SCHED1, (phase == 0) ? VT_RV_SCHED1_OPEN : VT_RV_SCHED1_CLOSED);
      while (vt_cycle < t0 + 12000) begin
        if (get_agent(0).outstanding() < 8 && get_agent(1).outstanding() < 16) vt_rv_random_chunks(8, 4);
        vt_cycles(4);
      end
      vt_wait_idle(40000, "traffic under forced per-bank refresh");
    end
    for (int ch = 0; ch < 2; ch++) begin
      refs[ch] = vt_rv_count(ch, MDC_OP_REFPB, start, vt_cycle);
      $display("RESULT refpb_traffic channel %0d: %0d REFPB, %0d ACT, %0d PRE, %0d column commands with auto-precharge",
               ch, refs[ch], vt_rv_count(ch, MDC_OP_ACT, start, vt_cycle), vt_rv_count(ch, MDC_OP_PRE, start, vt_cycle),
               vt_rv_count_ap(ch, start));
      if (refs[ch] == 0) vt_fail($sformatf("channel %0d issued no REFPB", ch));
    end
    vt_reg_wr(REG_SCHED1, vt_cfg.sched1);
    vt_finish();
  endtask

  function automatic int vt_rv_count_ap(int ch, longint from);
    int n = 0;
    foreach (vt_rv_log[ch][i]) if (vt_rv_log[ch][i].at >= from && vt_rv_log[ch][i].ap) n++;
    return n;
  endfunction

  // ==========================================================================
  // Forced all-bank refresh against a row-hit stream
  // ==========================================================================
  // Each channel re-reads one open row, so a refresh reaches its deadline at
  // POSTPONE (section 12.2). Its precharge ignores the hit rule and the REFAB
  // goes out on both channels in the same cycle, one cycle after the banks
  // are closed and the rules allow, for the registered join (section 12.7). Any PRE or PREA on a channel
  // whose traffic hits one row belongs to the refresh, so each such command
  // and each REFAB must be on its first legal cycle.
  localparam int VT_RV_JOIN_EXTRA = 1;

  task automatic vt_rv_hit_stream(int ch, int p, int depth, longint stop_at);
    int n = 0;
    while (vt_cycle < stop_at) begin
      if (get_agent(p).outstanding() < depth) begin
        void'(vt_rv_read(p, ch, 4'd3, 16'd77, 6'(n % 64), n % 8));
        n++;
      end
      @(posedge clk);
    end
  endtask

  // First legal cycle of a REFAB from the rules of section 5.3 that end in a
  // REFAB, taken from the log at the top set point. The device model drops a
  // command from its history once its reach has passed, so it names no rule
  // for a REFAB that went out later than the last one that bound it.
  function automatic longint vt_rv_refab_legal(int ch, int i);
    mdc_timing_set s = vt_ts[0];
    longint        legal = (i > 0) ? vt_rv_log[ch][i-1].at + 1 : vt_rv_log[ch][i].at;
    for (int j = i - 1; j >= 0 && vt_rv_log[ch][j].at > vt_rv_log[ch][i].at - 4096; j--) begin
      vt_rv_cmd_t  c = vt_rv_log[ch][j];
      int unsigned t = mdc_dev_model::ca_cycles(c.op, s);
      case (c.op)
        MDC_OP_PRE:             t = mdc_dev_model::max2(t, s.trppb);
        MDC_OP_PREA:            t = mdc_dev_model::max2(t, s.trpab);
        MDC_OP_REFAB:           t = mdc_dev_model::max2(t, s.trfcab);
        MDC_OP_REFPB:           t = mdc_dev_model::max2(t, s.trfcpb);
        MDC_OP_MRW, MDC_OP_MRR: t = mdc_dev_model::max2(t, s.tmrd);
        MDC_OP_PDX:             t = mdc_dev_model::max2(t, s.txp);
        MDC_OP_SRX:             t = mdc_dev_model::max2(t, s.txsr);
        MDC_OP_ZQL:             t = mdc_dev_model::max2(t, s.tzqlat);
        MDC_OP_RD:              if (c.ap) t = mdc_dev_model::max2(t, s.trdaact);
        MDC_OP_WR, MDC_OP_MWR:  if (c.ap) t = mdc_dev_model::max2(t, s.twraact);
        default: ;
      endcase
      if (t > 1 && c.at + longint'(t) > legal) legal = c.at + longint'(t);
    end
    return legal;
  endfunction

  // A REFAB of both channels is late by the cycles after the later of the
  // two first legal cycles. The precharge of the refresh is reported only,
  // because its first legal cycle can come before the request exists.
  task automatic vt_rv_check_refresh_steps(longint from, int extra, ref int checked);
    for (int ch = 0; ch < 2; ch++)
      foreach (vt_rv_log[ch][i]) begin
        vt_rv_cmd_t c = vt_rv_log[ch][i];
        longint     legal;
        if (c.at < from) continue;
        if (c.op == MDC_OP_PRE || c.op == MDC_OP_PREA) begin
          if (vt_rv_late(ch, i) > 0) $display("RESULT refresh precharge %s, %0d cycles late", vt_rv_text(ch, i),
                                              vt_rv_late(ch, i));
          continue;
        end
        if (c.op != MDC_OP_REFAB) continue;
        legal = vt_rv_refab_legal(ch, i);
        foreach (vt_rv_log[1-ch][j])
          if (vt_rv_log[1-ch][j].at == c.at && vt_rv_log[1-ch][j].op == MDC_OP_REFAB &&
              vt_rv_refab_legal(1 - ch, j) > legal)
            legal = vt_rv_refab_legal(1 - ch, j);
        checked++;
        if (c.at - legal > longint'(extra))
          vt_fail($sformatf("ch%0d REFAB at cycle %0d of a refresh at its deadline went out %0d cycles after the first cycle legal on every joining channel (%0d)",
                            ch, c.at, c.at - legal, legal));
      end
  endtask

  function automatic void vt_rv_check_pairs(longint from, bit expect_both);
    int alone = 0;
    int both = 0;
    foreach (vt_rv_log[0][i]) begin
      vt_rv_cmd_t c = vt_rv_log[0][i];
      bit         paired = 1'b0;
      if (c.at < from || c.op != MDC_OP_REFAB) continue;
      foreach (vt_rv_log[1][j]) if (vt_rv_log[1][j].at == c.at && vt_rv_log[1][j].op == MDC_OP_REFAB) paired = 1'b1;
      if (paired) both++;
      else begin
        alone++;
        if (expect_both) vt_fail($sformatf("REFAB on channel 0 at cycle %0d without one on channel 1", c.at));
      end
    end
    foreach (vt_rv_log[1][j]) begin
      vt_rv_cmd_t c = vt_rv_log[1][j];
      bit         paired = 1'b0;
      if (c.at < from || c.op != MDC_OP_REFAB) continue;
      foreach (vt_rv_log[0][i]) if (vt_rv_log[0][i].at == c.at && vt_rv_log[0][i].op == MDC_OP_REFAB) paired = 1'b1;
      if (!paired && expect_both) vt_fail($sformatf("REFAB on channel 1 at cycle %0d without one on channel 0", c.at));
    end
    $display("RESULT all-bank refresh: %0d REFAB on both channels together, %0d on channel 0 alone", both, alone);
    if (both + alone == 0) vt_fail("no REFAB was issued");
  endfunction

  task automatic vt_test_rv_ref_hit_stream();
    longint start;
    longint stop_at;
    int     checked = 0;
    vt_cfg.ctrl = 32'd1 << CTRL_REF_EN;
    vt_cfg.ref0 = 32'h0000_FF02;
    vt_bring_up();
    vt_rv_refresh_check(1'b0);
    vt_knobs(0, 0, 100, 100);
    vt_knobs(2, 0, 100, 100);
    vt_rv_start();
    start = vt_cycle;
    stop_at = vt_cycle + 8 * longint'(vt_ts[0].refiab * vt_ts[0].tick);
    fork
      vt_rv_hit_stream(0, 0, 12, stop_at);
      vt_rv_hit_stream(1, 2, 12, stop_at);
    join
    vt_wait_idle(20000, "row-hit streams");
    vt_rv_check_refresh_steps(start, VT_RV_JOIN_EXTRA, checked);
    vt_rv_check_pairs(start, 1'b1);
    $display("RESULT ref_hit_stream: %0d refresh commands checked, %0d RD on channel 0", checked,
             vt_rv_count(0, MDC_OP_RD, start, vt_cycle));
    if (checked == 0) vt_fail("no refresh command was checked");
    vt_finish();
  endtask

  // ==========================================================================
  // All-bank join with the other channel in a power state
  // ==========================================================================
  // Channel 0 re-reads one row with POSTPONE at 2, so its refreshes are
  // forced. Channel 1 is idle. In the first phase it may enter power-down,
  // and every REFAB of channel 0 must take channel 1 along (a joining
  // channel in power-down leaves it, section 12.7). In the second phase it
  // may enter self-refresh, cannot join, and must stay in self-refresh while
  // channel 0 refreshes alone and meets its deadlines.
  // Channel 1 has no work of its own, so it leaves power-down only for a
  // refresh. A refresh that channel 0 postpones under traffic must not keep
  // it awake (section 12.7), so its REFAB must follow its PDX within one
  // refresh interval.
  function automatic void vt_rv_check_awake(longint from);
    longint interval = longint'(vt_ts[0].refiab) * longint'(vt_ts[0].tick);
    foreach (vt_rv_log[1][i]) begin
      int r;
      if (vt_rv_log[1][i].at < from || vt_rv_log[1][i].op != MDC_OP_PDX) continue;
      r = vt_rv_find(1, MDC_OP_REFAB, vt_rv_log[1][i].at);
      if (r < 0) continue;
      $display("RESULT join_power: channel 1 PDX at %0d, its REFAB %0d cycles later, interval %0d", vt_rv_log[1][i].at,
               vt_rv_log[1][r].at - vt_rv_log[1][i].at, interval);
      if (vt_rv_log[1][r].at - vt_rv_log[1][i].at > interval)
        vt_fail($sformatf("idle channel 1 left power-down at cycle %0d and stayed awake %0d cycles for its REFAB",
                          vt_rv_log[1][i].at, vt_rv_log[1][r].at - vt_rv_log[1][i].at));
    end
  endfunction

  task automatic vt_test_rv_join_power();
    longint start;
    int     pde;
    int     sre;
    int     checked = 0;
    vt_cfg.ctrl = 32'd1 << CTRL_REF_EN;
    vt_cfg.ref0 = 32'h0000_FF02;
    vt_bring_up();
    vt_rv_refresh_check(1'b0);
    vt_reg_wr(REG_PWR0, {16'hFFFF, 16'd32});
    vt_reg_wr(REG_PWR1, VT_RV_PWR1_FREE);
    vt_knobs(0, 0, 100, 100);
    vt_rv_start();

    // Power-down on the idle channel
    vt_rv_ctrl((32'd1 << CTRL_REF_EN) | (32'd1 << CTRL_PD_EN));
    start = vt_cycle;
    vt_rv_hit_stream(0, 0, 12, vt_cycle + 6 * longint'(vt_ts[0].refiab * vt_ts[0].tick));
    vt_wait_idle(20000, "row-hit stream with channel 1 in power-down");
    pde = vt_rv_count(1, MDC_OP_PDE, start, vt_cycle);
    $display("RESULT join_power power-down: channel 1 PDE %0d PDX %0d", pde, vt_rv_count(1, MDC_OP_PDX, start, vt_cycle));
    if (pde == 0) vt_fail("channel 1 never entered power-down");
    vt_rv_check_awake(start);
    vt_rv_check_pairs(start, 1'b1);
    vt_rv_check_refresh_steps(start, VT_RV_JOIN_EXTRA, checked);

    // Self-refresh on the idle channel
    vt_rv_ctrl(32'd1 << CTRL_REF_EN);
    vt_cycles(200);
    vt_reg_wr(REG_PWR0, {16'd64, 16'hFFFF});
    vt_rv_ctrl((32'd1 << CTRL_REF_EN) | (32'd1 << CTRL_SR_EN));
    vt_cycles(2000);
    start = vt_cycle;
    if (vt_dev(1).power_state != mdc_dev_model::PS_SELF_REFRESH)
      vt_fail("channel 1 is not in self-refresh after 2000 idle cycles");
    vt_rv_hit_stream(0, 0, 12, vt_cycle + 6 * longint'(vt_ts[0].refiab * vt_ts[0].tick));
    vt_wait_idle(20000, "row-hit stream with channel 1 in self-refresh");
    sre = vt_rv_count(1, MDC_OP_SRX, start, vt_cycle);
    $display("RESULT join_power self-refresh: channel 0 REFAB %0d, channel 1 SRX %0d", vt_rv_count(0, MDC_OP_REFAB,
             start, vt_cycle), sre);
    if (sre != 0) vt_fail($sformatf("channel 1 left self-refresh %0d times with no work of its own", sre));
    if (vt_rv_count(0, MDC_OP_REFAB, start, vt_cycle) == 0) vt_fail("channel 0 issued no REFAB alone");
    vt_rv_ctrl(32'd1 << CTRL_REF_EN);
    vt_finish();
  endtask

  // ==========================================================================
  // Power-state entry against a read arriving around it
  // ==========================================================================
  // A read accepted at an AR handshake in cycle a waits for its channel from
  // t = a+5 (section 7.7) and holds off entry commands picked from t+3, so an
  // entry command (PREA, PDE or SRE) on the slot in cycle t+3 or earlier may
  // still go out, and one in t+4 or later, before the read is served, may not
  // (section 15). The entry is timed from a calibration run, and the AR is
  // swept across that boundary. The read must also wait for at most one
  // entry and one exit.
  // Cycles after t from which a waiting chunk holds off entry commands on
  // the slot (section 15)
  localparam int VT_RV_ENTRY_HOLD = 4;

  task automatic vt_rv_entry_race(bit self_refresh);
    bit [4:0]   entry = self_refresh ? MDC_OP_SRE : MDC_OP_PDE;
    bit [4:0]   leave = self_refresh ? MDC_OP_SRX : MDC_OP_PDX;
    longint     gap;
    longint     call_lag;
    int         idx;
    int         swept = 0;
    mdc_axi_txn r;
    vt_bring_up();
    vt_phy_offset(0);
    vt_knobs(0, 0, 100, 100);
    vt_reg_wr(REG_PWR0, self_refresh ? {16'd40, 16'hFFFF} : {16'hFFFF, 16'd24});
    vt_reg_wr(REG_PWR1, VT_RV_PWR1_FREE);
    vt_rv_start();
    vt_rv_ctrl(self_refresh ? (32'd1 << CTRL_SR_EN) : (32'd1 << CTRL_PD_EN));

    // Calibration: read beat to entry, and read call to AR handshake
    @(negedge clk);
    begin
      longint called = vt_cycle;
      r = vt_rv_read(0, 0, 4'd2, 16'd40, 6'd0, 1);
      vt_wait_txn(r, 20000);
      call_lag = vt_rv_ar[0][$] - called;
      vt_rv_wait_op(0, entry, vt_rv_rd_beat[0], 4000, idx);
      gap = vt_rv_log[0][idx].at - vt_rv_rd_beat[0];
      $display("NOTE entry %s %0d cycles after the last read beat, AR %0d cycles after the call",
               mdc_dev_model::op_name(entry), gap, call_lag);
    end

    for (int k = -3; k <= 3; k++) begin
      longint predicted;
      longint a;
      longint rd_at = -1;
      int     n_entry;
      int     n_leave;
      r = vt_rv_read(0, 0, 4'd2, 16'(41 + k + 3), 6'd0, 2);
      vt_wait_txn(r, 20000);
      predicted = vt_rv_rd_beat[0] + gap;
      while (vt_cycle < predicted - 5 - longint'(VT_RV_ENTRY_HOLD) + longint'(k) - call_lag) @(negedge clk);
      r = vt_rv_read(0, 0, 4'd6, 16'(60 + k + 3), 6'd0, 3);
      vt_wait_txn(r, 20000);
      a = vt_rv_ar[0][$];
      foreach (vt_rv_log[0][i]) if (vt_rv_log[0][i].at > a && vt_rv_log[0][i].op == MDC_OP_RD) begin
        rd_at = vt_rv_log[0][i].at;
        break;
      end
      n_entry = vt_rv_count(0, entry, a, rd_at);
      n_leave = vt_rv_count(0, leave, a, rd_at);
      foreach (vt_rv_log[0][i]) begin
        vt_rv_cmd_t c = vt_rv_log[0][i];
        if (c.at >= a + 5 + longint'(VT_RV_ENTRY_HOLD) && c.at < rd_at && (c.op == entry || c.op == MDC_OP_PREA))
          vt_fail($sformatf("offset %0d: %s on the slot at cycle %0d, %0d cycles after the AR handshake of a waiting read",
                            k, mdc_dev_model::op_name(c.op), c.at, c.at - a));
        if (c.op == entry && c.at >= a - 2 && c.at < rd_at) swept++;
      end
      $display("RESULT entry_race offset %0d: AR at %0d, predicted entry %0d, RD at %0d, %0d %s and %0d %s before it, read latency %0d",
               k, a, predicted, rd_at, n_entry, mdc_dev_model::op_name(entry), n_leave, mdc_dev_model::op_name(leave),
               r.t_resp - r.t_addr);
      if (n_entry > 1 || n_leave > 1)
        vt_fail($sformatf("offset %0d: the read waited for %0d entries and %0d exits", k, n_entry, n_leave));
      if (rd_at < 0) vt_fail($sformatf("offset %0d: no RD after the AR handshake", k));
    end
    if (swept == 0) vt_fail("no entry command fell near an AR handshake, so the boundary was not reached");
    vt_rv_ctrl(32'd0);
    vt_finish();
  endtask

  // ==========================================================================
  // Self-refresh entry against a rise of the display urgency
  // ==========================================================================
  // With LAT_U3 at 0 no power state is allowed at urgency 3 (section 15).
  // That cause holds off an entry command from the cycle in which it
  // appears, so an SRE picked in the cycle the urgency rises, and on the
  // slot one cycle later, must not go out. The rise is swept across the
  // predicted SRE.
  task automatic vt_test_rv_urgency_race();
    longint     gap;
    int         idx;
    int         checked = 0;
    mdc_axi_txn r;
    vt_bring_up();
    vt_phy_offset(0);
    vt_knobs(0, 0, 100, 100);
    vt_reg_wr(REG_PWR0, {16'd40, 16'hFFFF});
    vt_reg_wr(REG_PWR1, {8'h00, 8'hFF, 8'hFF, 8'hFF});
    vt_rv_start();
    vt_rv_ctrl(32'd1 << CTRL_SR_EN);

    r = vt_rv_read(0, 0, 4'd2, 16'd40, 6'd0, 1);
    vt_wait_txn(r, 20000);
    vt_rv_wait_op(0, MDC_OP_SRE, vt_rv_rd_beat[0], 4000, idx);
    gap = vt_rv_log[0][idx].at - vt_rv_rd_beat[0];
    $display("NOTE SRE %0d cycles after the last read beat", gap);

    for (int k = 0; k <= 4; k++) begin
      longint predicted;
      longint u;
      int     sre;
      r = vt_rv_read(0, 0, 4'd2, 16'(41 + k), 6'd0, 2);
      vt_wait_txn(r, 20000);
      predicted = vt_rv_rd_beat[0] + gap;
      u = predicted - longint'(k);
      while (vt_cycle < u) @(negedge clk);
      axi2_urgency = 2'd3;
      vt_cycles(200);
      sre = vt_rv_find(0, MDC_OP_SRE, u + 1);
      $display("RESULT urgency_race offset %0d: urgency 3 from cycle %0d, predicted SRE %0d, SRE after it %s", k, u,
               predicted, (sre < 0) ? "none" : $sformatf("at %0d", vt_rv_log[0][sre].at));
      if (sre >= 0) vt_fail($sformatf("offset %0d: SRE at cycle %0d, urgency 3 with LAT_U3 0 from cycle %0d", k,
                                      vt_rv_log[0][sre].at, u));
      if (k > 0) checked++;
      axi2_urgency = 2'd0;
      vt_cycles(20);
    end
    if (checked == 0) vt_fail("no offset was checked");
    vt_rv_ctrl(32'd0);
    vt_finish();
  endtask

  // ==========================================================================
  // Refresh due against a power-down entry in the slot
  // ==========================================================================
  // With POSTPONE and PULLIN at 0 a refresh is requested at every due of a
  // fixed grid. Reads are timed so that PDE lands in turn on each cycle
  // around a due. No command other than PDX may follow PDE, and the refresh
  // must still meet its deadline (sections 4.1, 12.2 and 15). The grid is
  // marked by the REFAB of the idle channel before power-down is enabled,
  // which lies a fixed number of cycles after each due.
  task automatic vt_test_rv_pde_vs_due();
    longint     interval;
    longint     phase;
    longint     gap;
    longint     lat;
    int         idx;
    int         near = 0;
    mdc_axi_txn r;
    vt_ts[0].refiab = 20;
    vt_cfg.ctrl = 32'd1 << CTRL_REF_EN;
    vt_cfg.ref0 = 32'h0000_FF00;
    vt_bring_up();
    vt_rv_refresh_check(1'b0);
    vt_phy_offset(0);
    vt_knobs(0, 0, 100, 100);
    vt_reg_wr(REG_PWR0, {16'hFFFF, 16'd16});
    vt_reg_wr(REG_PWR1, VT_RV_PWR1_FREE);
    vt_rv_start();

    // Due grid
    interval = longint'(vt_ts[0].refiab) * longint'(vt_ts[0].tick);
    vt_rv_wait_op(0, MDC_OP_REFAB, vt_cycle, 4000, idx);
    phase = vt_rv_log[0][idx].at;
    vt_rv_wait_op(0, MDC_OP_REFAB, phase + 1, 4000, idx);
    if (vt_rv_log[0][idx].at != phase + interval)
      vt_fail($sformatf("REFAB of the idle channel %0d cycles apart, interval %0d", vt_rv_log[0][idx].at - phase,
                        interval));
    phase = vt_rv_log[0][idx].at;

    // Read call to read beat, and read beat to PDE
    vt_rv_ctrl((32'd1 << CTRL_REF_EN) | (32'd1 << CTRL_PD_EN));
    while (vt_cycle < phase + interval + 300) @(negedge clk);
    begin
      longint called = vt_cycle;
      r = vt_rv_read(0, 0, 4'd2, 16'd40, 6'd0, 1);
      vt_wait_txn(r, 20000);
      lat = vt_rv_rd_beat[0] - called;
      vt_rv_wait_op(0, MDC_OP_PDE, vt_rv_rd_beat[0], 4000, idx);
      gap = vt_rv_log[0][idx].at - vt_rv_rd_beat[0];
    end
    $display("NOTE REFAB every %0d cycles, PDE %0d cycles after a read beat, read beat %0d cycles after the call",
             interval, gap, lat);

    // One due per offset from the REFAB mark
    for (int k = -10; k <= 4; k++) begin
      longint mark = phase + interval * ((vt_cycle - phase) / interval + 2);
      while (vt_cycle < mark + longint'(k) - gap - lat) @(negedge clk);
      r = vt_rv_read(0, 0, 4'd2, 16'(50 + k + 10), 6'd0, 2);
      vt_wait_txn(r, 20000);
      while (vt_cycle < mark + 400) @(negedge clk);
      idx = vt_rv_find(0, MDC_OP_PDE, mark - 40);
      if (idx >= 0 && vt_rv_log[0][idx].at <= mark + 10) begin
        near++;
        $display("RESULT pde_vs_due offset %0d: PDE at %0d, mark %0d, next %s", k, vt_rv_log[0][idx].at, mark,
                 (idx + 1 < vt_rv_log[0].size()) ? vt_rv_text(0, idx + 1) : "none");
      end else $display("RESULT pde_vs_due offset %0d: no PDE near the mark %0d", k, mark);
    end
    if (near == 0) vt_fail("no PDE fell near a refresh due");
    vt_rv_ctrl(32'd1 << CTRL_REF_EN);
    vt_finish();
  endtask

  // ==========================================================================
  // First command after the swap
  // ==========================================================================
  // With CTRL.TRAIN_EN at 0, a traffic command that is ready goes out exactly
  // max(tFC, 6) cycles after the swap (section 13.1, step 11), with the swap
  // in the cycle after the first one with clkm_req and clkm_ack low
  // (section 13.3). The targets have tFC of 2, 9 and 0.
  task automatic vt_test_rv_swap_first();
    int unsigned tfc [3] = '{2, 9, 0};
    int          path [3] = '{1, 2, 0};
    vt_ts[1].tfc = tfc[0];
    vt_ts[2].tfc = tfc[1];
    vt_ts[0].tfc = tfc[2];
    vt_fw_start(32'd0);
    vt_fw_traffic_start();
    vt_cycles(400);
    foreach (path[i]) begin
      longint      expected = (tfc[i] > 6) ? longint'(tfc[i]) : 64'd6;
      vt_fw_switch(path[i]);
      $display("RESULT swap_first switch %0d to set point %0d: first command %0d cycles after the swap, tFC %0d, expected %0d",
               i, path[i], vt_fw_first[i] - vt_fw_swap[i], tfc[i], expected);
      if (vt_fw_first[i] - vt_fw_swap[i] != expected)
        vt_fail($sformatf("switch %0d: first command %0d cycles after the swap, expected %0d", i,
                          vt_fw_first[i] - vt_fw_swap[i], expected));
      vt_cycles(300);
    end
    vt_fw_traffic_stop();
    vt_wait_idle(200000, "traffic after the switches");
    vt_fw_summary(3);
    vt_finish();
  endtask

  // ==========================================================================
  // Test list
  // ==========================================================================
  `VT_TEST("review_act_one",        200000, vt_test_rv_act_one())
  `VT_TEST("review_mrw_one",        400000, vt_test_rv_mrw_one())
  `VT_TEST("review_refpb_traffic",  400000, vt_test_rv_refpb_traffic())
  `VT_TEST("review_ref_hit_stream", 200000, vt_test_rv_ref_hit_stream())
  `VT_TEST("review_join_power",     400000, vt_test_rv_join_power())
  `VT_TEST("review_pd_entry_race",  200000, vt_rv_entry_race(1'b0))
  `VT_TEST("review_sr_entry_race",  200000, vt_rv_entry_race(1'b1))
  `VT_TEST("review_urgency_race",   200000, vt_test_rv_urgency_race())
  `VT_TEST("review_pde_vs_due",     200000, vt_test_rv_pde_vs_due())
  `VT_TEST("review_swap_first",     400000, vt_test_rv_swap_first())
