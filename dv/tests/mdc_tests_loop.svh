// ============================================================================
// mdc_tests_loop.svh : first-legal-cycle cases of the pick loop
// ============================================================================

  // ==========================================================================
  // Common steps
  // ==========================================================================
  // Each test loads its spacings into set point 1, which the bring-up
  // commits, and switches to it. Commands are taken from the recorder of the
  // back-to-back set, which gives each command its first legal cycle and
  // binding rule from the device model and the insertion cycle of its chunk.
  localparam int VT_LP_SET   = 1;
  localparam int VT_LP_READY = 6;

  int vt_lp_checked;
  int vt_lp_late;

  task automatic vt_lp_switch();
    bit [31:0] status;
    int        n;
    vt_reg_wr(REG_FSP_SWITCH, 32'(VT_LP_SET));
    for (n = 0; n < 40000; n++) begin
      vt_reg_rd(REG_STATUS, status);
      if (!status[STATUS_SWITCH_BUSY]) break;
    end
    if (status[STATUS_SWITCH_BUSY] || status[STATUS_ACTIVE_FSP_LSB+:2] != 2'(VT_LP_SET)) begin
      vt_fail($sformatf("switch to set point %0d did not finish (STATUS %08h)", VT_LP_SET, status));
      $fatal(1, "%s: switch did not finish", vt_name);
    end
    vt_cycles(20);
  endtask

  function automatic void vt_lp_ctrl(bit [31:0] enables);
    vt_cfg.ctrl = vt_cfg.ctrl | enables;
  endfunction

  // Earliest cycle a recorded command could have taken: its first legal
  // cycle, or the cycle after the command before it. A maintenance requester
  // sees its grant in the slot register, so its next command is two cycles
  // after its previous one at the earliest (section 5.4).
  function automatic longint vt_lp_legal(int ch, int i);
    vt_cmd_t c = vt_cmdr[ch][i];
    longint  legal = c.first;
    if (i > 0 && legal <= vt_cmdr[ch][i-1].at) legal = vt_cmdr[ch][i-1].at + 1;
    if (i > 0 && c.maint && vt_cmdr[ch][i-1].maint && vt_cmdr[ch][i-1].mreq == c.mreq &&
        legal < vt_cmdr[ch][i-1].at + 2)
      legal = vt_cmdr[ch][i-1].at + 2;
    return legal;
  endfunction

  function automatic string vt_lp_text(int ch, int i);
    vt_cmd_t c = vt_cmdr[ch][i];
    return $sformatf("ch%0d %s bank %0d at cycle %0d, first legal %0d, bound by %s", ch,
                     mdc_dev_model::op_name(c.op), c.bank, vt_rec_base + c.at, vt_rec_base + vt_lp_legal(ch, i),
                     c.rule);
  endfunction

  // The command was intended on its first legal cycle: a traffic command
  // whose chunk was inserted VT_LP_READY or more cycles before it, or a
  // maintenance command whose requester held its request in the cycle before.
  function automatic bit vt_lp_intended(int ch, int i);
    vt_cmd_t c = vt_cmdr[ch][i];
    longint  legal = vt_lp_legal(ch, i);
    longint  ins;
    if (c.maint) return (legal >= 1) && vt_rec[ch][legal-1].mreq[c.mreq];
    ins = vt_b2b_chunk_ins(ch, i);
    return (ins >= 0) && (ins + longint'(VT_LP_READY) <= legal);
  endfunction

  // An intended command goes out on its first legal cycle (Interface
  // Specification, section 5.4). A command of the case that was not intended
  // means that the case was not built, which fails as well. Other commands
  // are checked only where they were intended.
  function automatic void vt_lp_exact(int ch, int i, string what, bit must = 1'b1);
    vt_cmd_t c = vt_cmdr[ch][i];
    longint  late = c.at - vt_lp_legal(ch, i);
    if (!vt_lp_intended(ch, i)) begin
      if (must)
        vt_fail($sformatf("%s: %s was not ready ahead of its first legal cycle, case not built", what,
                          vt_lp_text(ch, i)));
      return;
    end
    vt_lp_checked++;
    if (late != 0) begin
      vt_lp_late++;
      vt_fail($sformatf("%s: %s went out %0d cycles after its first legal cycle (section 5.4)", what,
                        vt_lp_text(ch, i), late));
    end
  endfunction

  // Index of the first command of a kind at or after an index, or -1
  function automatic int vt_lp_find(int ch, bit [4:0] op, int from);
    for (int i = from; i < vt_cmdr[ch].size(); i++) if (vt_cmdr[ch][i].op == op) return i;
    return -1;
  endfunction

  task automatic vt_lp_wait_op(int ch, bit [4:0] op, int from, int limit, output int index);
    index = -1;
    for (int n = 0; n <= limit && index < 0; n++) begin
      @(posedge clk);
      index = vt_lp_find(ch, op, from);
    end
    if (index < 0) begin
      vt_fail($sformatf("no %s on channel %0d within %0d cycles", mdc_dev_model::op_name(op), ch, limit));
      $fatal(1, "%s: command not seen", vt_name);
    end
  endtask

  function automatic void vt_lp_read(int ch, bit [3:0] bank, bit [15:0] row, bit [5:0] col, int id);
    void'(get_agent(1).read(6'(id), 32'(get_ref().map.encode(ch, bank, row, col)), 0));
  endfunction

  function automatic void vt_lp_summary();
    $display("RESULT %s: %0d commands checked against their first legal cycle, %0d late", vt_name, vt_lp_checked,
             vt_lp_late);
    if (vt_lp_checked == 0) vt_fail("no command was checked");
  endfunction

  // ==========================================================================
  // Four-activate window at tRRD and CAACT 1
  // ==========================================================================
  // Twelve reads to closed banks of pairs 0 to 5 are queued behind a ZQ
  // latch, whose tZQLAT holds every command, so that the ACTs leave in
  // groups of four consecutive cycles and each fifth ACT waits for tFAW.
  // tRCD keeps the reads out of the burst. In the per-bank cases refreshes
  // fall due under the latch and go out with the burst, so REFPB takes
  // places in the window. The per-bank interval is the shortest that the
  // rows of section 12.8 accept with this tZQLAT, a little longer than the
  // latch. With CTRL.REFPB_FAW set a REFPB counts as an ACT
  // for tFAW (section 5.2), without it a REFPB does not delay an ACT.
  localparam int VT_LP_FAW   = 8;
  localparam int VT_LP_ZQLAT = 120;

  task automatic vt_test_lp_faw(bit refresh, bit refpb_faw);
    bit [3:0] banks [12] = '{0, 1, 2, 3, 4, 5, 8, 9, 10, 11, 12, 13};
    int       held_fifth = 0;
    int       refpb_held = 0;
    int       refpb_passed = 0;
    int       refpb_seen = 0;
    mdc_timing_set s = vt_ts[VT_LP_SET];

    s.trrd     = 1;
    s.ca_act   = 1;
    s.tfaw     = VT_LP_FAW;
    s.trcd     = 40;
    s.tzqlat   = VT_LP_ZQLAT;
    s.tzqcal   = 16;
    s.tpbr2act = 1;
    s.tpbr2pbr = 3;
    s.trfcpb   = 12;
    s.refipb   = (vt_dr_pb_need(s, refpb_faw) + vt_dr_tick(s) - 1) / vt_dr_tick(s);
    vt_cfg.sched1 = 32'h0000_0201;
    vt_cfg.ref0   = 32'h0000_2008;
    if (refresh) vt_lp_ctrl((32'd1 << CTRL_REF_PB) | (refpb_faw ? (32'd1 << CTRL_REFPB_FAW) : 32'd0));
    vt_bring_up();
    vt_lp_switch();
    if (refresh) begin
      for (int ch = 0; ch < 2; ch++) vt_dev(ch).start_refresh_check($time, 1'b1, 8, 0);
      vt_reg_wr(REG_CTRL, vt_cfg.ctrl | (32'd1 << CTRL_SKIP_INIT) | (32'd1 << CTRL_REF_EN));
    end
    vt_reg_wr(REG_CAL0, {16'd64, 16'd12});
    vt_reg_wr(REG_CTRL, vt_cfg.ctrl | (32'd1 << CTRL_SKIP_INIT) | (32'd1 << CTRL_ZQ_EN) |
                        (refresh ? (32'd1 << CTRL_REF_EN) : 32'd0));
    vt_knobs(1, 0, 100, 100);
    vt_record_start();

    for (int round = 0; round < 4; round++) begin
      int     ch = round % 2;
      int     zql;
      int     last;
      int     acts[$];
      longint members[$];
      longint act_only[$];
      vt_lp_wait_op(ch, MDC_OP_ZQL, vt_cmdr[ch].size(), 20000, zql);
      for (int i = 0; i < 12; i++) vt_lp_read(ch, banks[(i + 5 * round) % 12], 16'(200 + round), 6'(i), i);
      vt_wait_idle(20000, "reads queued behind the ZQ latch");
      vt_cycles(40);
      last = vt_cmdr[ch].size();

      // Every command of the channel after the latch
      for (int i = zql + 1; i < last; i++) begin
        vt_cmd_t c = vt_cmdr[ch][i];
        if (c.op == MDC_OP_ZQS || c.op == MDC_OP_ZQL) continue;
        vt_lp_exact(ch, i, $sformatf("round %0d", round), !c.maint);
        if (c.op == MDC_OP_REFPB) refpb_seen++;
        if (c.op == MDC_OP_ACT) acts.push_back(i);
      end
      if (acts.size() != 12) vt_fail($sformatf("round %0d: %0d ACTs on channel %0d, 12 expected", round, acts.size(), ch));

      // Window worked out from the spacing alone, with and without REFPB
      for (int i = zql + 1; i < last; i++) begin
        vt_cmd_t c = vt_cmdr[ch][i];
        if (c.op == MDC_OP_ACT) begin
          longint prev = vt_cmdr[ch][i-1].at;
          longint with_refpb = (members.size() >= 4) ? members[members.size()-4] + VT_LP_FAW : 0;
          longint acts_alone = (act_only.size() >= 4) ? act_only[act_only.size()-4] + VT_LP_FAW : 0;
          longint window = refpb_faw ? with_refpb : acts_alone;
          if (c.at < window)
            vt_fail($sformatf("round %0d: %s before its four-activate window ends at %0d", round, vt_lp_text(ch, i),
                              vt_rec_base + window));
          // Four ACTs in four consecutive cycles and the fifth on the end of the window
          if (!refresh && act_only.size() >= 4 && act_only[act_only.size()-1] - act_only[act_only.size()-4] == 3) begin
            held_fifth++;
            $display("RESULT %s round %0d: fifth ACT at %0d, first of the four at %0d", vt_name, round,
                     vt_rec_base + c.at, vt_rec_base + act_only[act_only.size()-4]);
            if (c.at != acts_alone)
              vt_fail($sformatf("round %0d: %s, four ACTs from cycle %0d, tFAW %0d", round, vt_lp_text(ch, i),
                                vt_rec_base + act_only[act_only.size()-4], VT_LP_FAW));
          end
          if (refresh && with_refpb > acts_alone && with_refpb > prev + 1) begin
            if (refpb_faw && c.at == with_refpb) refpb_held++;
            if (!refpb_faw && c.at < with_refpb) refpb_passed++;
          end
          members.push_back(c.at);
          act_only.push_back(c.at);
        end
        if (c.op == MDC_OP_REFPB) members.push_back(c.at);
      end
    end

    vt_recording = 1'b0;
    vt_reg_wr(REG_CTRL, vt_cfg.ctrl | (32'd1 << CTRL_SKIP_INIT) | (refresh ? (32'd1 << CTRL_REF_EN) : 32'd0));
    $display("RESULT %s: %0d fifth ACTs after four in a row, %0d REFPB after the latch, %0d ACTs held by a REFPB in the window, %0d ACTs that passed one",
             vt_name, held_fifth, refpb_seen, refpb_held, refpb_passed);
    if (!refresh && held_fifth < 4) vt_fail($sformatf("only %0d fifth ACTs followed four in a row", held_fifth));
    if (refresh && refpb_faw && refpb_held == 0) vt_fail("no ACT was held by a REFPB in its window");
    if (refresh && !refpb_faw && refpb_passed == 0) vt_fail("no ACT went out where a counted REFPB would have held it");
    vt_lp_summary();
    vt_finish();
  endtask

  // ==========================================================================
  // Exit from power-down and self-refresh
  // ==========================================================================
  // Reads are queued as soon as the entry command is seen. tCKE or tSR holds
  // the exit, so the exit goes out on its first legal cycle with the reads
  // already queued, and with tXP or tXSR at 1 the first ACT follows it in
  // the next cycle.
  localparam int VT_LP_HOLD = 40;

  task automatic vt_test_lp_exit(bit self_refresh);
    bit [4:0] entry = self_refresh ? MDC_OP_SRE : MDC_OP_PDE;
    bit [4:0] leave = self_refresh ? MDC_OP_SRX : MDC_OP_PDX;
    int       exits = 0;
    int       from [2];
    mdc_timing_set s = vt_ts[VT_LP_SET];

    s.tcke = VT_LP_HOLD;
    s.txp  = 1;
    s.tsr  = VT_LP_HOLD;
    s.txsr = 1;
    vt_cfg.sched1 = 32'h0000_0201;
    vt_bring_up();
    vt_lp_switch();
    vt_reg_wr(REG_PWR0, self_refresh ? {16'd64, 16'hFFFF} : {16'hFFFF, 16'd48});
    vt_reg_wr(REG_CTRL, vt_cfg.ctrl | (32'd1 << CTRL_SKIP_INIT) | (32'd1 << (self_refresh ? CTRL_SR_EN : CTRL_PD_EN)));
    vt_knobs(1, 0, 100, 100);
    vt_record_start();
    from = '{0, 0};

    for (int round = 0; round < 4; round++) begin
      int enter [2];
      bit queued [2];
      for (int ch = 0; ch < 2; ch++) queued[ch] = 1'b0;

      // Each channel gets its reads as soon as its entry command is seen
      for (int n = 0; !(queued[0] && queued[1]); n++) begin
        @(posedge clk);
        if (n > 20000) begin
          vt_fail($sformatf("round %0d: no %s on both channels within 20000 cycles", round,
                            mdc_dev_model::op_name(entry)));
          $fatal(1, "%s: entry not seen", vt_name);
        end
        for (int ch = 0; ch < 2; ch++)
          if (!queued[ch]) begin
            enter[ch] = vt_lp_find(ch, entry, from[ch]);
            if (enter[ch] >= 0) begin
              for (int i = 0; i < 4; i++) vt_lp_read(ch, 4'(3 * i + round), 16'(400 + round), 6'(i), 4 * ch + i);
              queued[ch] = 1'b1;
            end
          end
      end
      vt_wait_idle(20000, "reads after the entry");

      for (int ch = 0; ch < 2; ch++) begin
        int e = enter[ch];
        from[ch] = (e + 3 < vt_cmdr[ch].size()) ? e + 3 : vt_cmdr[ch].size();
        if (e + 2 >= vt_cmdr[ch].size() || vt_cmdr[ch][e+1].op != leave) begin
          vt_fail($sformatf("round %0d: %s not followed by %s", round, vt_lp_text(ch, e),
                            mdc_dev_model::op_name(leave)));
          continue;
        end
        $display("RESULT %s round %0d ch%0d: %s at %0d, %s at %0d, %s at %0d", vt_name, round, ch,
                 mdc_dev_model::op_name(entry), vt_rec_base + vt_cmdr[ch][e].at, mdc_dev_model::op_name(leave),
                 vt_rec_base + vt_cmdr[ch][e+1].at, mdc_dev_model::op_name(vt_cmdr[ch][e+2].op),
                 vt_rec_base + vt_cmdr[ch][e+2].at);
        vt_lp_exact(ch, e + 1, $sformatf("round %0d exit", round));
        vt_lp_exact(ch, e + 2, $sformatf("round %0d first command after the exit", round));
        if (vt_cmdr[ch][e+1].at - vt_cmdr[ch][e].at != longint'(VT_LP_HOLD))
          vt_fail($sformatf("round %0d: %s %0d cycles after %s, %s %0d", round, mdc_dev_model::op_name(leave),
                            vt_cmdr[ch][e+1].at - vt_cmdr[ch][e].at, mdc_dev_model::op_name(entry),
                            self_refresh ? "tSR" : "tCKE", VT_LP_HOLD));
        if (vt_cmdr[ch][e+2].op != MDC_OP_ACT || vt_cmdr[ch][e+2].at != vt_cmdr[ch][e+1].at + 1)
          vt_fail($sformatf("round %0d: %s after the exit, %s 1", round, vt_lp_text(ch, e + 2),
                            self_refresh ? "tXSR" : "tXP"));
        exits++;
      end
    end

    vt_recording = 1'b0;
    vt_reg_wr(REG_CTRL, vt_cfg.ctrl | (32'd1 << CTRL_SKIP_INIT));
    $display("RESULT %s: %0d exits checked", vt_name, exits);
    if (exits == 0) vt_fail("no exit was checked");
    vt_lp_summary();
    vt_finish();
  endtask

  // ==========================================================================
  // Test list
  // ==========================================================================
  `VT_TEST("loop_faw",           300000, vt_test_lp_faw(1'b0, 1'b0))
  `VT_TEST("loop_faw_refpb_on",  300000, vt_test_lp_faw(1'b1, 1'b1))
  `VT_TEST("loop_faw_refpb_off", 300000, vt_test_lp_faw(1'b1, 1'b0))
  `VT_TEST("loop_pd_exit",       300000, vt_test_lp_exit(1'b0))
  `VT_TEST("loop_sr_exit",       300000, vt_test_lp_exit(1'b1))
