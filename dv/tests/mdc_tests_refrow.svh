// ============================================================================
// mdc_tests_refrow.svh : programming rows with the close-out of a refresh
// ============================================================================

  // ==========================================================================
  // Deadline rows of section 12.8
  // ==========================================================================
  // M is the longest wait after a command granted before a refresh masks
  // its banks, so it counts tZQLAT and tMRD whatever CTRL.ZQ_EN and
  // REF1.MR4_EN hold. H adds the precharge step and takes an exit from
  // power-down where that is longer, and the second row of each mode leaves
  // room for tXSR after self-refresh. REF1.MR4_EN is 0 in the tests of this
  // file, so Emin is 4 and L is REFIAB * TICK or REFIPB * TICK.
  function automatic int vt_dr_tick(mdc_timing_set s);
    return vt_id_max(int'(s.tick), 1);
  endfunction

  function automatic int vt_dr_wait(mdc_timing_set s);
    int m = vt_id_max(vt_id_max(int'(s.tras), int'(s.trtp)), int'(s.twtp));
    m = vt_id_max(m, vt_id_max(int'(s.trdaact), int'(s.twraact)));
    return vt_id_max(m, vt_id_max(int'(s.tzqlat), int'(s.tmrd)));
  endfunction

  function automatic int vt_dr_precharge(mdc_timing_set s);
    return vt_id_max(int'(s.trpab), int'(s.trppb));
  endfunction

  function automatic int vt_dr_hab(mdc_timing_set s);
    int cab = vt_dr_wait(s) + int'(s.tppd) + vt_dr_precharge(s);
    return vt_id_max(cab, int'(s.tcke + s.txp));
  endfunction

  function automatic int vt_dr_hpb(mdc_timing_set s, bit refpb_faw);
    int cpb = vt_dr_wait(s) + 3 * int'(s.tppd) + vt_dr_precharge(s);
    if (refpb_faw) cpb += vt_id_max(int'(s.tfaw), int'(s.trrd));
    return vt_id_max(cpb, int'(s.tcke + s.txp));
  endfunction

  function automatic int vt_dr_ab_interval(mdc_timing_set s);
    return vt_id_max(int'(s.refiab), 1) * vt_dr_tick(s);
  endfunction

  function automatic int vt_dr_pb_interval(mdc_timing_set s);
    return vt_id_max(int'(s.refipb), 1) * vt_dr_tick(s);
  endfunction

  // First row of each mode
  function automatic int vt_dr_ab_row(mdc_timing_set s);
    return vt_id_max(int'(s.trfcab), vt_dr_hab(s)) + vt_dr_hab(s) + 32;
  endfunction

  function automatic int vt_dr_pb_row(mdc_timing_set s, bit refpb_faw);
    return vt_id_max(int'(s.tpbr2pbr), vt_dr_hpb(s, refpb_faw)) + 24;
  endfunction

  // Twice the shortest L of the self-refresh row of each mode
  function automatic int vt_dr_ab_exit(mdc_timing_set s);
    return int'(s.txsr) + vt_dr_tick(s) + vt_dr_hab(s) + 32;
  endfunction

  function automatic int vt_dr_pb_exit(mdc_timing_set s);
    return int'(s.txsr) + vt_dr_tick(s) + 24;
  endfunction

  function automatic bit vt_dr_ab_inside(mdc_timing_set s);
    int l = vt_dr_ab_interval(s);
    return l >= vt_dr_ab_row(s) && 2 * l >= vt_dr_ab_exit(s);
  endfunction

  function automatic bit vt_dr_pb_inside(mdc_timing_set s, bit refpb_faw);
    int l = vt_dr_pb_interval(s);
    return l >= vt_dr_pb_row(s, refpb_faw) && 2 * l >= vt_dr_pb_exit(s) && 8 * l >= int'(s.trfcpb);
  endfunction

  // Shortest L inside the rows at the TICK of the set
  function automatic int vt_dr_ab_need(mdc_timing_set s);
    return vt_id_max(vt_dr_ab_row(s), (vt_dr_ab_exit(s) + 1) / 2);
  endfunction

  function automatic int vt_dr_pb_need(mdc_timing_set s, bit refpb_faw);
    int need = vt_id_max(vt_dr_pb_row(s, refpb_faw), (vt_dr_pb_exit(s) + 1) / 2);
    return vt_id_max(need, (int'(s.trfcpb) + 7) / 8);
  endfunction

  // Longest TICK up to 30 cycles that divides l
  function automatic int vt_dr_tick_for(int l);
    for (int t = 30; t > 1; t--) if (l % t == 0) return t;
    return 1;
  endfunction

  // ==========================================================================
  // Swap of set 0 for a copy
  // ==========================================================================
  // A commit of set 0 followed by a switch to set point 0 loads the copy at
  // the swap (section 5.5). The clock keeps its period, so the new TICK
  // counts from the first cycle in which the controller has registered
  // clkm_ack high (section 12.1). The device models are handed the copy at
  // the falling edge inside that cycle, which is where their tick count
  // first uses it. No command goes out between clkm_ack and the swap.
  localparam int VT_RR_LATE = 30;

  bit            vt_rr_on;
  bit            vt_rr_watch;
  bit            vt_rr_ack_seen;
  bit            vt_rr_ack_taken;
  longint        vt_rr_swap_at;
  mdc_timing_set vt_rr_next;
  bit            vt_rr_irq_q;
  longint        vt_rr_irq_rise;

  always @(negedge clk) begin
    if (vt_rr_on && rst_n) begin
      if (irq && !vt_rr_irq_q && vt_rr_irq_rise < 0) vt_rr_irq_rise = vt_cycle;
      vt_rr_irq_q = irq;
      if (vt_rr_watch) begin
        if (vt_rr_ack_seen && !vt_rr_ack_taken) begin
          for (int ch = 0; ch < 2; ch++) vt_dev(ch).set_tset(0, vt_rr_next);
          vt_rr_ack_taken = 1'b1;
        end
        if (clkm_ack) vt_rr_ack_seen = 1'b1;
        else if (vt_rr_ack_seen) begin
          vt_rr_swap_at = vt_cycle;
          vt_rr_watch   = 1'b0;
        end
      end
    end
  end

  task automatic vt_rr_switch(mdc_timing_set s);
    bit [31:0] status;
    int        n;
    s.pack();
    for (int w = 0; w < TSET_WORDS; w++) vt_reg_wr(REG_TSET_SHADOW + 12'(4 * w), s.words[w]);
    vt_reg_wr(REG_COMMIT, 32'd1);
    vt_rr_next      = s.copy();
    vt_rr_ack_seen  = 1'b0;
    vt_rr_ack_taken = 1'b0;
    vt_rr_swap_at   = -1;
    vt_rr_irq_rise  = -1;
    vt_rr_watch     = 1'b1;
    vt_reg_wr(REG_FSP_SWITCH, 32'd0);
    for (n = 0; n < 100000 && vt_rr_swap_at < 0; n++) @(negedge clk);
    if (vt_rr_swap_at < 0) begin
      vt_fail($sformatf("no swap within %0d cycles of the switch request", n));
      $fatal(1, "%s: switch did not finish", vt_name);
    end
    vt_ts[0] = s;
    while (vt_cycle < vt_rr_swap_at + longint'(VT_RR_LATE)) @(negedge clk);
    n = 0;
    do begin
      vt_reg_rd(REG_STATUS, status);
      n++;
    end while (status[STATUS_SWITCH_BUSY] && n < 20000);
    if (status[STATUS_SWITCH_BUSY]) vt_fail("STATUS.SWITCH_BUSY still set after the swap");
  endtask

  // ==========================================================================
  // STATUS and IRQ_STATUS over APB
  // ==========================================================================
  // REF_UNMET must follow a change within 30 cycles (section 12.8). The irq
  // line, enabled for the two REF_UNMET events only, must rise within 30
  // cycles of the change on a rise and stay low otherwise. The one cycle
  // allowed beyond is the input register of clkm_ack or the APB access.
  task automatic vt_rr_expect(bit unmet, bit rise, longint changed_at, string what);
    bit [31:0] status;
    bit [31:0] irq_bits;
    bit [ 1:0] want = unmet ? 2'b11 : 2'b00;
    bit [ 1:0] events;
    while (vt_cycle < changed_at + longint'(VT_RR_LATE)) @(negedge clk);
    vt_reg_rd(REG_STATUS, status);
    vt_reg_rd(REG_IRQ_STATUS, irq_bits);
    events = {irq_bits[IRQ_REF_UNMET_CH1], irq_bits[IRQ_REF_UNMET_CH0]};
    $display("RESULT %s %s: STATUS.REF_UNMET %b, IRQ_STATUS.REF_UNMET %b, irq rose at cycle %0d, change at cycle %0d",
             vt_name, what, status[STATUS_REF_UNMET_LSB+:2], events, vt_rr_irq_rise, changed_at);
    if (status[STATUS_REF_UNMET_LSB+:2] != want)
      vt_fail($sformatf("%s: STATUS.REF_UNMET %b, %b expected (section 12.8)", what, status[STATUS_REF_UNMET_LSB+:2],
                        want));
    if (events != (rise ? 2'b11 : 2'b00))
      vt_fail($sformatf("%s: IRQ_STATUS.REF_UNMET %b, %b expected (section 12.8)", what, events,
                        rise ? 2'b11 : 2'b00));
    if (rise && vt_rr_irq_rise < 0) vt_fail($sformatf("%s: irq did not rise", what));
    else if (rise && vt_rr_irq_rise - changed_at > longint'(VT_RR_LATE) + 1)
      vt_fail($sformatf("%s: irq rose %0d cycles after the change, more than %0d", what, vt_rr_irq_rise - changed_at,
                        VT_RR_LATE));
    if (!rise && vt_rr_irq_rise >= 0) vt_fail($sformatf("%s: irq rose at cycle %0d with no rise of REF_UNMET", what,
                                                        vt_rr_irq_rise));
    vt_reg_wr(REG_IRQ_STATUS, vt_id_bit(IRQ_REF_UNMET_CH0) | vt_id_bit(IRQ_REF_UNMET_CH1));
    vt_cycles(2);
    vt_rr_irq_rise = -1;
  endtask

  // ==========================================================================
  // Per-bank rows, exactly and one cycle below
  // ==========================================================================
  // Set 0 is given a tpbR2pbR of 30 cycles and a tXSR of 40 cycles, and in
  // turn a first per-bank row decided by tWTP, tWRA_ACT, tRDA_ACT, tZQLAT
  // and tMRD through M, by tCKE + tXP, and by tpbR2pbR. REFIPB places L
  // exactly at that row and one cycle below it, through switches to set
  // point 0 that load committed copies of set 0. Ticks are one cycle long
  // throughout, so that no swap changes the length of a tick (section 5.1). The last points move
  // tXSR to the self-refresh row at an L of 150 cycles and one cycle beyond
  // it. After every swap STATUS.REF_UNMET of both channels and the
  // REF_UNMET events are read over APB, and read again after a dwell of 16
  // intervals with refresh running and the channels idle. The device models
  // check every deadline throughout.
  //
  // The switch blackout lasts several per-bank intervals here, so SWITCH_WIN
  // is 10 with POSTPONE 6 and PULLIN 5, inside the window rows.
  localparam int        VT_RR_TPBR2PBR = 30;
  localparam int        VT_RR_TXSR     = 40;
  localparam int        VT_RR_EXIT_L   = 150;
  localparam int        VT_RR_TFC      = 24;
  localparam bit [31:0] VT_RR_MAINT    = 32'h0001_010A;
  localparam int        VT_RR_DWELL    = 16;

  typedef enum int {
    VT_RR_TWTP,
    VT_RR_TWRA_ACT,
    VT_RR_TRDA_ACT,
    VT_RR_TZQLAT,
    VT_RR_TMRD,
    VT_RR_EXIT_PD,
    VT_RR_SPACING,
    VT_RR_TXSR_ROW
  } vt_rr_term_e;

  typedef struct {
    vt_rr_term_e term;
    bit          below;
    string       what;
  } vt_rr_point_t;

  function automatic mdc_timing_set vt_rr_term_set(mdc_timing_set base, vt_rr_term_e term);
    mdc_timing_set s = base.copy();
    s.tfc      = VT_RR_TFC;
    s.tpbr2pbr = VT_RR_TPBR2PBR;
    s.txsr     = VT_RR_TXSR;
    case (term)
      VT_RR_TWTP:     s.twtp = 60;
      VT_RR_TWRA_ACT: s.twraact = 70;
      VT_RR_TRDA_ACT: s.trdaact = 75;
      VT_RR_TZQLAT:   s.tzqlat = 80;
      VT_RR_TMRD:     s.tmrd = 66;
      VT_RR_EXIT_PD: begin
        s.tcke = 50;
        s.txp  = 50;
      end
      VT_RR_SPACING:  s.tpbr2pbr = 110;
      default: ;
    endcase
    return s;
  endfunction

  // The term decides the row it is meant to, and the point sits at that row
  // or one cycle below it
  function automatic mdc_timing_set vt_rr_point(mdc_timing_set base, vt_rr_point_t p);
    mdc_timing_set s = vt_rr_term_set(base, p.term);
    int            l;
    s.tick = 1;
    if (p.term == VT_RR_TXSR_ROW) begin
      l      = VT_RR_EXIT_L;
      s.txsr = 2 * l - 1 - 24 + (p.below ? 1 : 0);
    end else l = vt_dr_pb_row(s, 1'b0) - (p.below ? 1 : 0);
    s.refipb = l;
    return s;
  endfunction

  function automatic bit vt_rr_placed(mdc_timing_set base, vt_rr_point_t p);
    mdc_timing_set s = vt_rr_point(base, p);
    mdc_timing_set plain = vt_rr_term_set(base, VT_RR_TXSR_ROW);
    int            m = vt_dr_wait(s);
    int            l = vt_dr_pb_interval(s);
    bit            decides;
    if (vt_dr_pb_inside(s, 1'b0) == p.below) return 1'b0;
    case (p.term)
      VT_RR_TWTP:     decides = m == int'(s.twtp) && m > vt_dr_wait(plain);
      VT_RR_TWRA_ACT: decides = m == int'(s.twraact) && m > vt_dr_wait(plain);
      VT_RR_TRDA_ACT: decides = m == int'(s.trdaact) && m > vt_dr_wait(plain);
      VT_RR_TZQLAT:   decides = m == int'(s.tzqlat) && m > vt_dr_wait(plain);
      VT_RR_TMRD:     decides = m == int'(s.tmrd) && m > vt_dr_wait(plain);
      VT_RR_EXIT_PD:  decides = vt_dr_hpb(s, 1'b0) == int'(s.tcke + s.txp) && vt_dr_hpb(s, 1'b0) > vt_dr_hpb(plain, 1'b0);
      VT_RR_SPACING:  decides = int'(s.tpbr2pbr) > vt_dr_hpb(s, 1'b0);
      default:        return l >= vt_dr_pb_row(s, 1'b0) && 2 * l - vt_dr_pb_exit(s) == (p.below ? -1 : 0);
    endcase
    return decides && l == vt_dr_pb_row(s, 1'b0) - (p.below ? 1 : 0) && 2 * l >= vt_dr_pb_exit(s) + 2;
  endfunction

  function automatic void vt_rr_describe(mdc_timing_set s, string what);
    $display("NOTE %s %s: L %0d cycles (TICK %0d, REFIPB %0d), M %0d, H %0d, tpbR2pbR %0d, first row %0d, 2L against %0d (tXSR %0d), %s",
             vt_name, what, vt_dr_pb_interval(s), vt_dr_tick(s), s.refipb, vt_dr_wait(s), vt_dr_hpb(s, 1'b0),
             s.tpbr2pbr, vt_dr_pb_row(s, 1'b0), vt_dr_pb_exit(s), s.txsr,
             vt_dr_pb_inside(s, 1'b0) ? "inside" : "outside");
  endfunction

  task automatic vt_test_rr_closeout();
    mdc_timing_set base = vt_ts[0].copy();
    mdc_timing_set s;
    vt_rr_point_t  points[$];
    bit            unmet_q;
    bit     [31:0] status;

    // The first point is taken at bring-up, the others by switches
    points.push_back('{VT_RR_TWTP, 1'b0, "tWTP, at the row"});
    points.push_back('{VT_RR_TWTP, 1'b1, "tWTP, one below the row"});
    points.push_back('{VT_RR_TWTP, 1'b0, "tWTP, back at the row"});
    points.push_back('{VT_RR_TWRA_ACT, 1'b0, "tWRA_ACT, at the row"});
    points.push_back('{VT_RR_TWRA_ACT, 1'b1, "tWRA_ACT, one below the row"});
    points.push_back('{VT_RR_TRDA_ACT, 1'b1, "tRDA_ACT, one below the row"});
    points.push_back('{VT_RR_TRDA_ACT, 1'b0, "tRDA_ACT, at the row"});
    points.push_back('{VT_RR_TZQLAT, 1'b1, "tZQLAT, one below the row"});
    points.push_back('{VT_RR_TZQLAT, 1'b0, "tZQLAT, at the row"});
    points.push_back('{VT_RR_TMRD, 1'b0, "tMRD, at the row"});
    points.push_back('{VT_RR_TMRD, 1'b1, "tMRD, one below the row"});
    points.push_back('{VT_RR_EXIT_PD, 1'b0, "tCKE + tXP, at the row"});
    points.push_back('{VT_RR_EXIT_PD, 1'b1, "tCKE + tXP, one below the row"});
    points.push_back('{VT_RR_SPACING, 1'b1, "tpbR2pbR, one below the row"});
    points.push_back('{VT_RR_SPACING, 1'b0, "tpbR2pbR, at the row"});
    points.push_back('{VT_RR_TXSR_ROW, 1'b0, "tXSR, at the self-refresh row"});
    points.push_back('{VT_RR_TXSR_ROW, 1'b1, "tXSR, one cycle beyond the self-refresh row"});
    points.push_back('{VT_RR_TXSR_ROW, 1'b0, "tXSR, back at the self-refresh row"});
    foreach (points[i])
      if (!vt_rr_placed(base, points[i])) vt_fail($sformatf("point \"%s\" is not where its place puts it", points[i].what));

    vt_cfg.ctrl = vt_id_bit(CTRL_REF_PB);
    vt_cfg.ref0 = {16'd0, 8'd32, 4'd5, 4'd6};
    s = vt_rr_point(base, points[0]);
    vt_ts[0] = s;
    vt_bring_up();
    vt_reg_wr(REG_MAINT_WIN, VT_RR_MAINT);
    vt_reg_wr(REG_IRQ_ENABLE, vt_id_bit(IRQ_REF_UNMET_CH0) | vt_id_bit(IRQ_REF_UNMET_CH1));
    vt_rr_irq_q    = irq;
    vt_rr_irq_rise = -1;
    vt_rr_on       = 1'b1;
    vt_rr_expect(1'b0, 1'b0, vt_cycle, "refresh off");

    // Refresh on at the first point
    vt_rr_describe(s, points[0].what);
    vt_cfg.ctrl = vt_id_bit(CTRL_REF_PB) | vt_id_bit(CTRL_REF_EN);
    vt_id_arm_refresh_check(1'b1, int'(vt_cfg.ref0[3:0]), int'(vt_cfg.ref0[7:4]));
    vt_reg_wr(REG_CTRL, vt_cfg.ctrl | vt_id_bit(CTRL_SKIP_INIT));
    vt_rr_expect(1'b0, 1'b0, vt_cycle, points[0].what);
    vt_cycles(VT_RR_DWELL * vt_dr_pb_interval(s));
    unmet_q = 1'b0;

    for (int i = 1; i < points.size(); i++) begin
      bit unmet;
      s     = vt_rr_point(base, points[i]);
      unmet = !vt_dr_pb_inside(s, 1'b0);
      vt_rr_describe(s, points[i].what);
      vt_rr_switch(s);
      vt_rr_expect(unmet, unmet && !unmet_q, vt_rr_swap_at, points[i].what);
      vt_cycles(VT_RR_DWELL * vt_dr_pb_interval(s));
      vt_reg_rd(REG_STATUS, status);
      if (status[STATUS_REF_UNMET_LSB+:2] != (unmet ? 2'b11 : 2'b00))
        vt_fail($sformatf("%s: STATUS.REF_UNMET %b after %0d intervals", points[i].what,
                          status[STATUS_REF_UNMET_LSB+:2], VT_RR_DWELL));
      unmet_q = unmet;
    end
    vt_rr_on = 1'b0;
    vt_finish();
  endtask

  // ==========================================================================
  // Per-bank deadlines at the close-out row under open-row traffic
  // ==========================================================================
  // Set 0 keeps tpbR2pbR at 54 cycles and is given a tWTP of 49 and a
  // tWRA_ACT of 60, so M is 60 cycles, H is 79 and the first per-bank row
  // puts L at 103 cycles, above the self-refresh row at the default tXSR.
  // One-cycle ticks, REFIPB at the row, POSTPONE 1 and PULLIN 2. Phases of
  // idle time, which pulls refreshes in and moves the round order,
  // alternate with reads and writes on every bank of both channels. Rows come mostly from a few
  // per bank, so that row hits keep rows open, and the page policy turns
  // between open, adaptive and closed, so that forced refreshes close pairs
  // by PRE after reads and writes and wait for tRDA_ACT or tWRA_ACT after
  // auto-precharge. The device models check every deadline of section 12.6.
  // The test reports the least margin of any pair to its limit of
  // 8 * L * (POSTPONE + 1) cycles at its REFPB. It requires, on both
  // channels, forced refreshes that followed a close of their own pair under
  // traffic, and on either channel one that followed an auto-precharge. A
  // refresh counts as forced with the debt at POSTPONE or its pair within two
  // intervals of the limit.
  localparam int VT_RR_PHASES = 32;

  bit     vt_rr_dl_on;
  int     vt_rr_dl_interval;
  int     vt_rr_dl_limit;
  int     vt_rr_dl_reach;
  int     vt_rr_dl_postpone;
  longint vt_rr_dl_last   [2][8];
  longint vt_rr_dl_close  [2][16];
  bit     vt_rr_dl_by_ap  [2][16];
  longint vt_rr_dl_margin [2];
  longint vt_rr_dl_oldest [2];
  int     vt_rr_dl_refpb  [2];
  int     vt_rr_dl_forced [2];
  int     vt_rr_dl_closed [2][2];

  function automatic bit vt_rr_dl_busy(int ch);
    return !get_agent(2 * ch).idle() || !get_agent(2 * ch + 1).idle();
  endfunction

  function automatic void vt_rr_dl_refpb_seen(int ch, int pair);
    longint age = vt_cycle - vt_rr_dl_last[ch][pair];
    longint margin = longint'(vt_rr_dl_limit) - age;
    int     debt = vt_mt_debt(ch);
    bit     forced = debt >= vt_rr_dl_postpone || margin <= longint'(2 * vt_rr_dl_interval);
    int     bank = -1;
    string  how = "PRE";
    for (int b = pair; b < 16; b += 8)
      if (vt_rr_dl_close[ch][b] >= vt_cycle - longint'(vt_rr_dl_reach) &&
          (bank < 0 || vt_rr_dl_close[ch][b] > vt_rr_dl_close[ch][bank]))
        bank = b;
    vt_rr_dl_refpb[ch]++;
    if (age > vt_rr_dl_oldest[ch]) vt_rr_dl_oldest[ch] = age;
    if (margin < vt_rr_dl_margin[ch]) begin
      vt_rr_dl_margin[ch] = margin;
      $display("NOTE %s channel %0d: pair %0d refreshed at cycle %0d with %0d cycles to its limit, debt %0d", vt_name,
               ch, pair, vt_cycle, margin, debt);
    end
    if (margin < 0)
      vt_fail($sformatf("channel %0d pair %0d refreshed at cycle %0d, %0d cycles after the one before, limit %0d",
                        ch, pair, vt_cycle, age, vt_rr_dl_limit));
    if (!forced) return;
    vt_rr_dl_forced[ch]++;
    if (bank < 0 || !vt_rr_dl_busy(ch)) return;
    if (vt_rr_dl_by_ap[ch][bank]) how = "auto-precharge";
    if (margin <= longint'(vt_rr_dl_interval))
      $display("NOTE %s channel %0d: forced REFPB of pair %0d at cycle %0d, %0d cycles after %s to bank %0d, debt %0d, margin %0d cycles",
               vt_name, ch, pair, vt_cycle, vt_cycle - vt_rr_dl_close[ch][bank], how, bank, debt, margin);
    vt_rr_dl_closed[ch][vt_rr_dl_by_ap[ch][bank]]++;
  endfunction

  always @(negedge clk) begin
    if (vt_rr_dl_on && rst_n)
      for (int ch = 0; ch < 2; ch++)
        if (phy_cmd_valid[ch]) begin
          automatic bit [4:0] op = phy_cmd_op[5*ch+:5];
          automatic int       bank = int'(phy_cmd_bank[4*ch+:4]);
          if (op == MDC_OP_PRE || (mdc_dev_model::is_col(op) && phy_cmd_ap[ch])) begin
            vt_rr_dl_close[ch][bank] = vt_cycle;
            vt_rr_dl_by_ap[ch][bank] = (op != MDC_OP_PRE);
          end
          if (op == MDC_OP_REFPB) begin
            vt_rr_dl_refpb_seen(ch, bank % 8);
            vt_rr_dl_last[ch][bank%8] = vt_cycle;
          end
        end
  end

  // Reads and writes, at most depth outstanding on each port. Ports 0 and 1
  // go to channel 0 and ports 2 and 3 to channel 1. Most rows are one of four
  // per bank.
  function automatic void vt_rr_dl_top_up(int depth);
    for (int p = 0; p < MDC_NUM_PORTS; p++)
      while (get_agent(p).outstanding() < depth) begin
        bit [ 3:0] bank = 4'($urandom_range(15));
        bit [15:0] row = pct_hit(80) ? 16'($urandom_range(3)) : 16'($urandom_range(60, 8));
        bit [ 5:0] col = 6'($urandom_range(63));
        int        id = int'($urandom_range(15));
        if (pct_hit(50)) void'(vt_rv_write(p, p / 2, bank, row, col, id));
        else void'(vt_rv_read(p, p / 2, bank, row, col, id));
      end
  endfunction

  task automatic vt_test_rr_deadline();
    mdc_timing_set s = vt_ts[0].copy();
    int            reached = 0;
    bit     [31:0] status;
    bit     [ 1:0] pages [3] = '{2'd0, 2'd2, 2'd1};
    s.tick     = 1;
    s.tpbr2pbr = 54;
    s.twtp     = 49;
    s.twraact  = s.twtp + s.trppb;
    s.refipb   = vt_dr_pb_need(s, 1'b0);
    vt_ts[0] = s;
    vt_cfg.ctrl   = vt_id_bit(CTRL_REF_PB);
    vt_cfg.ref0   = {16'd0, 8'd32, 4'd2, 4'd1};
    vt_cfg.sched1 = {vt_cfg.sched1[31:2], pages[0]};
    vt_rr_dl_interval = vt_dr_pb_interval(s);
    vt_rr_dl_postpone = int'(vt_cfg.ref0[3:0]);
    vt_rr_dl_limit    = 8 * vt_rr_dl_interval * (vt_rr_dl_postpone + 1);
    vt_rr_dl_reach    = vt_dr_hpb(s, 1'b0) + 8;
    if (vt_dr_hpb(s, 1'b0) <= int'(s.tpbr2pbr) || !vt_dr_pb_inside(s, 1'b0) ||
        vt_dr_pb_interval(s) != vt_dr_pb_row(s, 1'b0))
      vt_fail("the programming is not at the first per-bank row with H above tpbR2pbR");
    vt_rr_describe(s, "programming");
    vt_bring_up();
    for (int ch = 0; ch < 2; ch++) begin
      vt_rr_dl_last[ch]   = '{default: vt_cycle};
      vt_rr_dl_close[ch]  = '{default: -1};
      vt_rr_dl_by_ap[ch]  = '{default: 1'b0};
      vt_rr_dl_margin[ch] = longint'(vt_rr_dl_limit);
      vt_rr_dl_oldest[ch] = 0;
      vt_rr_dl_refpb[ch]  = 0;
      vt_rr_dl_forced[ch] = 0;
      vt_rr_dl_closed[ch] = '{0, 0};
    end
    vt_cfg.ctrl = vt_id_bit(CTRL_REF_PB) | vt_id_bit(CTRL_REF_EN);
    vt_id_arm_refresh_check(1'b1, vt_rr_dl_postpone, int'(vt_cfg.ref0[7:4]));
    vt_reg_wr(REG_CTRL, vt_cfg.ctrl | vt_id_bit(CTRL_SKIP_INIT));
    vt_rr_dl_on = 1'b1;
    vt_cycles(VT_RR_LATE);
    vt_reg_rd(REG_STATUS, status);
    $display("RESULT %s: STATUS.REF_UNMET %b at the per-bank row", vt_name, status[STATUS_REF_UNMET_LSB+:2]);
    if (status[STATUS_REF_UNMET_LSB+:2] != 2'b00)
      vt_fail($sformatf("STATUS.REF_UNMET %b at the per-bank row (section 12.8)", status[STATUS_REF_UNMET_LSB+:2]));

    for (int phase = 0; phase < VT_RR_PHASES; phase++) begin
      longint stop_at;
      vt_reg_wr(REG_SCHED1, {vt_cfg.sched1[31:2], pages[phase%3]});
      vt_cycles(int'($urandom_range(6 * vt_rr_dl_interval, 2 * vt_rr_dl_interval)));
      stop_at = vt_cycle + longint'($urandom_range(32 * vt_rr_dl_interval, 8 * vt_rr_dl_interval));
      while (vt_cycle < stop_at) begin
        vt_rr_dl_top_up(12);
        vt_cycles(4);
      end
      vt_wait_idle(100000, "traffic of the phase");
    end
    vt_cycles(2 * vt_rr_dl_limit);
    vt_rr_dl_on = 1'b0;

    for (int ch = 0; ch < 2; ch++) begin
      $display("RESULT %s channel %0d: %0d REFPB, %0d forced, %0d forced right after a close of their pair under traffic (%0d by PRE, %0d by auto-precharge), longest pair age %0d cycles",
               vt_name, ch, vt_rr_dl_refpb[ch], vt_rr_dl_forced[ch], vt_rr_dl_closed[ch][0] + vt_rr_dl_closed[ch][1],
               vt_rr_dl_closed[ch][0], vt_rr_dl_closed[ch][1], vt_rr_dl_oldest[ch]);
      $display("RESULT %s channel %0d: tightest margin %0d cycles to the limit of %0d cycles (L %0d, H %0d)",
               vt_name, ch, vt_rr_dl_margin[ch], vt_rr_dl_limit, vt_rr_dl_interval, vt_dr_hpb(s, 1'b0));
      if (vt_rr_dl_closed[ch][0] + vt_rr_dl_closed[ch][1] == 0)
        vt_fail($sformatf("channel %0d: no forced refresh followed a close of its pair under traffic", ch));
      reached += vt_rr_dl_closed[ch][1];
    end
    if (reached == 0) vt_fail("no forced refresh followed an auto-precharge of its pair under traffic");
    vt_reg_rd(REG_STATUS, status);
    if (status[STATUS_REF_UNMET_LSB+:2] != 2'b00)
      vt_fail($sformatf("STATUS.REF_UNMET %b at the end (section 12.8)", status[STATUS_REF_UNMET_LSB+:2]));
    vt_finish();
  endtask

  // ==========================================================================
  // All-bank row with the close-out of a forced refresh
  // ==========================================================================
  // A refresh forced at its deadline masks the traffic of its channel, and
  // its REFAB still waits for the close-out of the commands granted before
  // the mask, or for tZQLAT of a ZQL granted just before it. The first
  // all-bank row must cover that wait, and the row without it,
  // tRFCab + tRPab + 8, does not.
  function automatic int vt_ad_old_row(mdc_timing_set s);
    return int'(s.trfcab + s.trpab) + 8;
  endfunction

  // TICK and REFIAB for an interval of exactly l cycles
  function automatic mdc_timing_set vt_ad_at(mdc_timing_set base, int l);
    mdc_timing_set s = base.copy();
    s.tick   = vt_dr_tick_for(l);
    s.refiab = l / int'(s.tick);
    return s;
  endfunction

  function automatic void vt_ad_describe(mdc_timing_set s, string what);
    $display("NOTE %s %s: L %0d cycles (TICK %0d, REFIAB %0d), M %0d, H %0d, first row %0d, 2L against %0d (tXSR %0d), row without the close-out %0d, %s",
             vt_name, what, vt_dr_ab_interval(s), vt_dr_tick(s), s.refiab, vt_dr_wait(s), vt_dr_hab(s),
             vt_dr_ab_row(s), vt_dr_ab_exit(s), s.txsr, vt_ad_old_row(s),
             vt_dr_ab_inside(s) ? "inside" : "outside");
  endfunction

  // ==========================================================================
  // Forced refreshes seen at the ports
  // ==========================================================================
  // Sampled at the falling edge, after the device model has taken the
  // command of the rising edge. The debt is the device model's count, which
  // already holds a REFAB of that edge. A refresh is forced from the due
  // that brings the debt to POSTPONE, or from a REFAB that leaves it there,
  // until its REFAB. Its close-out waited on traffic when the PREA after the
  // force, or the REFAB itself, was bound by tRAS, tRTP, tWTP, tRDA_ACT or
  // tWRA_ACT and the REFAB came more than tRPab + 4 cycles after the force,
  // which leaves the presentation of the request and the aligned REFAB
  // cycle (sections 12.7 and 12.8). The force is taken from the device
  // model's hypothesis with the fewest dues, so that the wait is not
  // overstated. The REFAB was held by a ZQL when that rule was tZQLAT and
  // the ZQL went out no more than VT_AD_ZQL_NEAR cycles before the force in
  // the hypothesis with the most dues, the earliest the engine can have
  // reached its deadline.
  localparam int VT_AD_NOTES    = 4;
  localparam int VT_AD_ZQL_NEAR = 8;

  bit         vt_ad_on;
  int         vt_ad_postpone;
  int         vt_ad_trpab;
  mdc_dev_cmd vt_ad_seen      [2];
  longint     vt_ad_forced_at [2];
  longint     vt_ad_early_at  [2];
  longint     vt_ad_prea_at   [2];
  string      vt_ad_prea_rule [2];
  longint     vt_ad_zql_at    [2];
  int         vt_ad_refab     [2];
  int         vt_ad_zql       [2];
  int         vt_ad_forced    [2];
  int         vt_ad_waited    [2];
  int         vt_ad_zq_held   [2];
  int         vt_ad_zq_any    [2];
  int         vt_ad_past      [2];
  int         vt_ad_debt_max  [2];
  longint     vt_ad_wait_max  [2];

  function automatic void vt_ad_reset();
    for (int ch = 0; ch < 2; ch++) begin
      vt_ad_seen[ch]      = vt_dev(ch).last_cmd;
      vt_ad_forced_at[ch] = -1;
      vt_ad_early_at[ch]  = -1;
      vt_ad_prea_at[ch]   = -1;
      vt_ad_prea_rule[ch] = "";
      vt_ad_zql_at[ch]    = -1;
      vt_ad_refab[ch]     = 0;
      vt_ad_zql[ch]       = 0;
      vt_ad_forced[ch]    = 0;
      vt_ad_waited[ch]    = 0;
      vt_ad_zq_held[ch]   = 0;
      vt_ad_zq_any[ch]    = 0;
      vt_ad_past[ch]      = 0;
      vt_ad_debt_max[ch]  = -1000;
      vt_ad_wait_max[ch]  = 0;
    end
  endfunction

  // Debt in the device model's hypothesis with the most dues, which places
  // a due no later than the engine does
  function automatic int vt_ad_debt_early(int ch);
    mdc_dev_model d = vt_dev(ch);
    longint       most = d.ref_due;
    foreach (d.trackers[i]) if (d.trackers[i].dues > most) most = d.trackers[i].dues;
    return int'(most - d.ref_issued);
  endfunction

  function automatic bit vt_ad_traffic_rule(string rule);
    return rule == "tRAS" || rule == "tRTP" || rule == "tWTP" || rule == "tRDA_ACT" || rule == "tWRA_ACT";
  endfunction

  function automatic void vt_ad_refab_seen(int ch, string rule, int debt);
    int     prior = debt + 1;
    longint wait_for;
    bit     after_prea;
    string  close_rule;
    vt_ad_refab[ch]++;
    if (prior > vt_ad_postpone) vt_ad_past[ch]++;
    if (prior >= vt_ad_postpone && vt_ad_forced_at[ch] >= 0) begin
      wait_for   = vt_cycle - vt_ad_forced_at[ch];
      after_prea = vt_ad_prea_at[ch] >= vt_ad_forced_at[ch];
      close_rule = after_prea ? vt_ad_prea_rule[ch] : rule;
      vt_ad_forced[ch]++;
      if (wait_for > vt_ad_wait_max[ch]) vt_ad_wait_max[ch] = wait_for;
      if ((vt_ad_traffic_rule(close_rule) || vt_ad_traffic_rule(rule)) && wait_for > longint'(vt_ad_trpab) + 4) begin
        if (vt_ad_waited[ch] < VT_AD_NOTES)
          $display("NOTE %s channel %0d: forced REFAB at cycle %0d, %0d cycles after the force, %s bound by %s, debt %0d before it",
                   vt_name, ch, vt_cycle, wait_for, after_prea ? "PREA" : "REFAB", close_rule, prior);
        vt_ad_waited[ch]++;
      end
      if (close_rule == "tZQLAT" || rule == "tZQLAT") vt_ad_zq_any[ch]++;
      if ((close_rule == "tZQLAT" || rule == "tZQLAT") && vt_ad_early_at[ch] >= 0 &&
          vt_ad_zql_at[ch] >= vt_ad_early_at[ch] - longint'(VT_AD_ZQL_NEAR)) begin
        if (vt_ad_zq_held[ch] < VT_AD_NOTES)
          $display("NOTE %s channel %0d: forced REFAB at cycle %0d, %0d cycles after the force, held by the ZQL at cycle %0d, earliest force at cycle %0d, debt %0d before it",
                   vt_name, ch, vt_cycle, wait_for, vt_ad_zql_at[ch], vt_ad_early_at[ch], prior);
        vt_ad_zq_held[ch]++;
      end
    end
    vt_ad_forced_at[ch] = (debt >= vt_ad_postpone) ? vt_cycle : -1;
    vt_ad_early_at[ch]  = (vt_ad_debt_early(ch) >= vt_ad_postpone) ? vt_cycle : -1;
  endfunction

  always @(negedge clk) begin
    if (vt_ad_on && rst_n)
      for (int ch = 0; ch < 2; ch++) begin
        automatic mdc_dev_model d = vt_dev(ch);
        automatic int           debt = vt_mt_debt(ch);
        if (debt > vt_ad_debt_max[ch]) vt_ad_debt_max[ch] = debt;
        if (d.last_cmd != null && d.last_cmd != vt_ad_seen[ch]) begin
          case (d.last_cmd.op)
            MDC_OP_PREA: begin
              vt_ad_prea_at[ch]   = vt_cycle;
              vt_ad_prea_rule[ch] = d.last_rule;
            end
            MDC_OP_ZQL: begin
              vt_ad_zql_at[ch] = vt_cycle;
              vt_ad_zql[ch]++;
            end
            MDC_OP_REFAB: vt_ad_refab_seen(ch, d.last_rule, debt);
            default: ;
          endcase
          vt_ad_seen[ch] = d.last_cmd;
        end
        if (debt >= vt_ad_postpone && vt_ad_forced_at[ch] < 0) vt_ad_forced_at[ch] = vt_cycle;
        if (vt_ad_debt_early(ch) >= vt_ad_postpone && vt_ad_early_at[ch] < 0) vt_ad_early_at[ch] = vt_cycle;
      end
  end

  // ==========================================================================
  // Traffic and programming
  // ==========================================================================
  localparam int        VT_AD_INTERVALS = 300;
  localparam int        VT_AD_SETTLE    = 8;
  localparam int        VT_AD_DEPTH     = 10;
  localparam int        VT_AD_TXSR      = 40;
  localparam int        VT_AD_EXIT_STEP = 40;
  localparam int        VT_AD_ZQS_LAG   = 51;
  localparam bit [31:0] VT_AD_REF0      = 32'h0000_2022;
  localparam bit [31:0] VT_AD_CAL0      = {16'd0, 16'd2};

  // Reads and writes of one chunk from every port to both channels, to eight
  // rows of every bank
  function automatic void vt_ad_top_up(int depth);
    for (int p = 0; p < MDC_NUM_PORTS; p++)
      while (get_agent(p).outstanding() < depth) begin
        int        ch = int'($urandom_range(1));
        bit [ 3:0] bank = 4'($urandom_range(15));
        bit [15:0] row = 16'($urandom_range(7));
        bit [ 5:0] col = 6'($urandom_range(63));
        int        id = int'($urandom_range(15));
        if (pct_hit(50)) void'(vt_rv_write(p, ch, bank, row, col, id));
        else void'(vt_rv_read(p, ch, bank, row, col, id));
      end
  endfunction

  // Set 0 of the top set point with a close-out of tRAS + tRPab = 63 cycles
  // against an interval of 60 cycles, which the row without the close-out
  // accepts. tXSR is short, so that the first row decides.
  function automatic mdc_timing_set vt_ad_close_set(mdc_timing_set base);
    mdc_timing_set s = base.copy();
    s.tick    = 30;
    s.refiab  = 2;
    s.trfcab  = 20;
    s.tras    = 50;
    s.trc     = 64;
    s.trcd    = 11;
    s.trppb   = 11;
    s.trpab   = 13;
    s.trrd    = 3;
    s.tfaw    = 12;
    s.trtp    = 5;
    s.twtp    = 28;
    s.trdaact = 16;
    s.twraact = 39;
    s.txsr    = VT_AD_TXSR;
    return s;
  endfunction

  // The same with a close-out of 29 cycles and a tZQLAT of 56 cycles, which
  // decides M, so that only a ZQL can hold a forced refresh past the interval
  function automatic mdc_timing_set vt_ad_zq_set(mdc_timing_set base);
    mdc_timing_set s = vt_ad_close_set(base);
    s.tras    = 16;
    s.trc     = 28;
    s.twtp    = 16;
    s.twraact = 27;
    s.tzqlat  = 56;
    return s;
  endfunction

  // ==========================================================================
  // All-bank deadlines at the close-out
  // ==========================================================================
  // POSTPONE 2, PULLIN 2, IDLE 32, MAINT_WIN at reset and the closed page
  // policy, so that nearly every access opens a row. Every port keeps ten
  // reads and writes outstanding for VT_AD_INTERVALS intervals. With ZQ
  // calibration on, TICK is L and REFIAB 1, so that every tick is a due.
  // CAL0.PERIOD 2 and LIMIT 0 then put a ZQS at its deadline two cycles
  // after every other due, unless a refresh at its deadline goes first, and
  // a tZQCAL of L - 3 cycles places its ZQL one cycle before the next due,
  // which often brings the debt to POSTPONE. At the row under this traffic
  // every other due forces a refresh, and the ZQ deadline meets those dues.
  // The ZQS then waits for that REFAB and tRFCab after it, about tRFCab + 51
  // cycles after the due, so tZQCAL is 2L - 3 cycles less that wait, which
  // places the ZQL just before the next forcing due.
  //
  // Outside the rows, STATUS.REF_UNMET must read 1 on both channels, and the
  // deadline check of the device models is then off, because the debt may
  // pass POSTPONE (section 12.8). Once the ports are idle, the debt must come
  // down to 0 within VT_AD_SETTLE intervals. The active set is then swapped
  // for copies at the first row, one cycle below it, at the self-refresh row
  // (through tXSR) and one tXSR cycle beyond it, where REF_UNMET must read
  // 0, 1, 0 and 1. Inside the rows, with L exactly at the first row,
  // REF_UNMET must read 0 and the device models check every deadline. Each
  // test requires forced refreshes whose REFAB waited on what it is about,
  // on both channels. ab_deadline_zqlat requires ZQL commands just before
  // the force. The placement of ab_deadline_zqlat_inside depends on the
  // close-out before each ZQS, so that test requires only forced
  // refreshes held by a ZQL.
  function automatic mdc_timing_set vt_ad_exit_point(mdc_timing_set base, int l, int beyond);
    mdc_timing_set s = vt_ad_at(base, l);
    s.txsr = 2 * l - vt_dr_tick(s) - vt_dr_hab(s) - 32 + beyond;
    return s;
  endfunction

  task automatic vt_ad_point(mdc_timing_set s, bit unmet, bit rise, string what);
    vt_ad_describe(s, what);
    if (vt_dr_ab_inside(s) == unmet) vt_fail($sformatf("point \"%s\" is not where it should be", what));
    vt_rr_switch(s);
    vt_rr_expect(unmet, rise, vt_rr_swap_at, what);
  endtask

  task automatic vt_test_ad_deadline(bit zq, bit outside);
    mdc_timing_set s = zq ? vt_ad_zq_set(vt_ts[0]) : vt_ad_close_set(vt_ts[0]);
    int            row = vt_dr_ab_row(s);
    int            l;
    bit     [31:0] enables = vt_id_bit(CTRL_REF_EN) | (zq ? vt_id_bit(CTRL_ZQ_EN) : 32'd0);
    bit     [31:0] status;
    bit     [ 1:0] unmet;
    longint        stop_at;
    longint        idle_at;
    int            settled [2];
    if (!outside) s = vt_ad_at(s, row);
    l = vt_dr_ab_interval(s);
    if (zq) begin
      s.tick   = l;
      s.refiab = 1;
      s.tzqcal = outside ? l - 3 : 2 * l - 3 - int'(s.trfcab) - VT_AD_ZQS_LAG;
    end
    vt_ad_describe(s, "programming");
    if (l < vt_ad_old_row(s))
      vt_fail("the programming is outside the row without the close-out, so it tests nothing new");
    if (outside && vt_dr_ab_inside(s)) vt_fail("the programming is not outside the rows");
    if (!outside && !(vt_dr_ab_inside(s) && l == row)) vt_fail("the programming is not at the first row");

    vt_ts[0]      = s;
    vt_cfg.ctrl   = '0;
    vt_cfg.ref0   = VT_AD_REF0;
    vt_cfg.sched1 = {vt_cfg.sched1[31:2], 2'd1};
    vt_ad_postpone = int'(vt_cfg.ref0[3:0]);
    vt_ad_trpab    = int'(s.trpab);
    vt_bring_up();
    vt_reg_wr(REG_CAL0, VT_AD_CAL0);
    vt_reg_wr(REG_IRQ_ENABLE, vt_id_bit(IRQ_REF_UNMET_CH0) | vt_id_bit(IRQ_REF_UNMET_CH1));
    vt_rr_irq_q    = irq;
    vt_rr_irq_rise = -1;
    vt_rr_on       = 1'b1;

    // Refresh on, and the report of the rows
    vt_cfg.ctrl = enables;
    vt_id_arm_refresh_check(1'b0, vt_ad_postpone, int'(vt_cfg.ref0[7:4]));
    vt_reg_wr(REG_CTRL, vt_cfg.ctrl | vt_id_bit(CTRL_SKIP_INIT));
    vt_rr_expect(outside, outside, vt_cycle, "refresh on");
    vt_reg_rd(REG_STATUS, status);
    unmet = status[STATUS_REF_UNMET_LSB+:2];
    for (int ch = 0; ch < 2; ch++)
      if (unmet[ch] && outside)
        vt_dev(ch).stop_refresh_check("STATUS.REF_UNMET reports the programming outside the all-bank rows (section 12.8)");

    // Traffic
    vt_ad_reset();
    vt_ad_on = 1'b1;
    stop_at  = vt_cycle + longint'(VT_AD_INTERVALS * l);
    while (vt_cycle < stop_at) begin
      vt_ad_top_up(VT_AD_DEPTH);
      vt_cycles(4);
    end
    vt_wait_idle(200000, "traffic under forced refreshes");
    idle_at = vt_cycle;

    // Debt after the traffic
    settled = '{-1, -1};
    while (vt_cycle < idle_at + longint'(VT_AD_SETTLE * l) && (settled[0] < 0 || settled[1] < 0)) begin
      @(negedge clk);
      for (int ch = 0; ch < 2; ch++) if (settled[ch] < 0 && vt_mt_debt(ch) <= 0) settled[ch] = int'(vt_cycle - idle_at);
    end
    vt_ad_on = 1'b0;

    for (int ch = 0; ch < 2; ch++) begin
      $display("RESULT %s channel %0d: %0d REFAB, %0d forced, %0d waited on the close-out of traffic, %0d held by a ZQL (%0d of them just before the force) of %0d ZQL, longest wait %0d cycles against L %0d",
               vt_name, ch, vt_ad_refab[ch], vt_ad_forced[ch], vt_ad_waited[ch], vt_ad_zq_any[ch], vt_ad_zq_held[ch],
               vt_ad_zql[ch], vt_ad_wait_max[ch], l);
      $display("RESULT %s channel %0d: highest debt %0d, %0d REFAB with the debt past POSTPONE %0d, debt at 0 or below %0d cycles after the ports went idle",
               vt_name, ch, vt_ad_debt_max[ch], vt_ad_past[ch], vt_ad_postpone, settled[ch]);
      if (settled[ch] < 0)
        vt_fail($sformatf("channel %0d: debt %0d still above 0 %0d intervals after the ports went idle", ch,
                          vt_mt_debt(ch), VT_AD_SETTLE));
      if (vt_ad_waited[ch] == 0)
        vt_fail($sformatf("channel %0d: no forced REFAB waited on the close-out of traffic", ch));
      if (zq && outside && vt_ad_zq_held[ch] == 0)
        vt_fail($sformatf("channel %0d: no forced REFAB was held by a ZQL just before the force", ch));
      if (zq && vt_ad_zq_any[ch] == 0) vt_fail($sformatf("channel %0d: no forced REFAB was held by a ZQL", ch));
    end

    // Report at the edges of both rows
    if (outside) begin
      vt_ad_point(vt_ad_at(s, row), 1'b0, 1'b0, "at the first row");
      vt_ad_point(vt_ad_at(s, row - 1), 1'b1, 1'b1, "one cycle below the first row");
      vt_ad_point(vt_ad_exit_point(s, row + VT_AD_EXIT_STEP, 0), 1'b0, 1'b0, "at the self-refresh row");
      vt_ad_point(vt_ad_exit_point(s, row + VT_AD_EXIT_STEP, 1), 1'b1, 1'b1, "one tXSR cycle beyond the self-refresh row");
    end else begin
      vt_reg_rd(REG_STATUS, status);
      if (status[STATUS_REF_UNMET_LSB+:2] != 2'b00)
        vt_fail($sformatf("STATUS.REF_UNMET %b at the end (section 12.8)", status[STATUS_REF_UNMET_LSB+:2]));
    end
    vt_rr_on = 1'b0;
    vt_finish();
  endtask

  // ==========================================================================
  // Test list
  // ==========================================================================
  `VT_TEST("refpb_row_closeout",      400000, vt_test_rr_closeout())
  `VT_TEST("refpb_closeout_deadline", 800000, vt_test_rr_deadline())
  `VT_TEST("ab_deadline_closeout",    400000, vt_test_ad_deadline(1'b0, 1'b1))
  `VT_TEST("ab_deadline_inside",      400000, vt_test_ad_deadline(1'b0, 1'b0))
  `VT_TEST("ab_deadline_zqlat",       400000, vt_test_ad_deadline(1'b1, 1'b1))
  `VT_TEST("ab_deadline_zqlat_inside", 400000, vt_test_ad_deadline(1'b1, 1'b0))
