// ============================================================================
// mdc_tests_refrow.svh : per-bank programming row with the pair close-out
// ============================================================================

  // ==========================================================================
  // Terms of the per-bank row
  // ==========================================================================
  // The per-bank row of section 12.8 is L >= max(tpbR2pbR, tRPpb, Cpb) + 8
  // and 8 * L >= tRFCpb, where Cpb is the close-out of a pair. REF1.MR4_EN is
  // 0 in these tests, so Emin is 4 and L is REFIPB * TICK.
  function automatic int vt_rr_close_out(mdc_timing_set s);
    int c = vt_id_max(vt_id_max(int'(s.tras), int'(s.trtp)), int'(s.twtp)) + int'(s.trppb);
    return vt_id_max(vt_id_max(c, int'(s.trdaact)), int'(s.twraact));
  endfunction

  function automatic int vt_rr_interval(mdc_timing_set s);
    return vt_id_max(int'(s.refipb), 1) * vt_id_max(int'(s.tick), 1);
  endfunction

  function automatic int vt_rr_row(mdc_timing_set s);
    return vt_id_max(vt_id_max(int'(s.tpbr2pbr), int'(s.trppb)), vt_rr_close_out(s)) + 8;
  endfunction

  function automatic int vt_rr_old_row(mdc_timing_set s);
    return vt_id_max(int'(s.tpbr2pbr), int'(s.trppb)) + 8;
  endfunction

  function automatic bit vt_rr_inside(mdc_timing_set s);
    return vt_rr_interval(s) >= vt_rr_row(s) && 8 * vt_rr_interval(s) >= int'(s.trfcpb);
  endfunction

  function automatic bit vt_rr_old_inside(mdc_timing_set s);
    return vt_rr_interval(s) >= vt_rr_old_row(s) && 8 * vt_rr_interval(s) >= int'(s.trfcpb);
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
  // Per-bank row at the close-out, exactly and one cycle below
  // ==========================================================================
  // Set 0 is given a tpbR2pbR of 30 cycles and, in turn, a close-out decided
  // by tWTP, by tWRA_ACT and by tRDA_ACT, each longer than tpbR2pbR. TICK
  // and REFIPB place L exactly at the row and one cycle below it, through
  // switches to set point 0 that load committed copies of set 0. One point
  // sits at the row without the close-out, where the close-out alone decides.
  // The last pair of points has the close-out below tpbR2pbR, where the row
  // is decided by tpbR2pbR as before. After every swap STATUS.REF_UNMET of
  // both channels and the REF_UNMET events are read over APB, and read again
  // after a dwell of 16 intervals with refresh running and the channels idle.
  // The device models check every deadline throughout.
  //
  // The switch blackout lasts several per-bank intervals here, so SWITCH_WIN
  // is 10 with POSTPONE 6 and PULLIN 5, inside the window rows.
  localparam int        VT_RR_TPBR2PBR = 30;
  localparam int        VT_RR_TFC      = 24;
  localparam bit [31:0] VT_RR_MAINT    = 32'h0001_010A;
  localparam int        VT_RR_DWELL    = 16;

  typedef enum int {
    VT_RR_AT_ROW,
    VT_RR_BELOW_ROW,
    VT_RR_AT_OLD_ROW
  } vt_rr_place_e;

  typedef struct {
    int           variant;
    int           tick;
    int           refipb;
    vt_rr_place_e place;
    string        what;
  } vt_rr_point_t;

  // Close-out variants: 0 tWTP, 1 tWRA_ACT, 2 tRDA_ACT, 3 below tpbR2pbR
  function automatic mdc_timing_set vt_rr_point(mdc_timing_set base, vt_rr_point_t p);
    mdc_timing_set s = base.copy();
    s.tfc      = VT_RR_TFC;
    s.tpbr2pbr = VT_RR_TPBR2PBR;
    case (p.variant)
      0: s.twtp = 31;
      1: s.twraact = 60;
      2: s.trdaact = 70;
      default: s.tpbr2pbr = 54;
    endcase
    s.tick   = p.tick;
    s.refipb = p.refipb;
    return s;
  endfunction

  // A point sits where its place says, with the close-out above tpbR2pbR
  // except in variant 3
  function automatic bit vt_rr_placed(mdc_timing_set s, vt_rr_point_t p);
    int l = vt_rr_interval(s);
    if ((p.variant < 3) != (vt_rr_close_out(s) > int'(s.tpbr2pbr))) return 1'b0;
    if (8 * l < int'(s.trfcpb)) return 1'b0;
    case (p.place)
      VT_RR_AT_ROW:    return l == vt_rr_row(s);
      VT_RR_BELOW_ROW: return l == vt_rr_row(s) - 1;
      default:         return l == vt_rr_old_row(s) && l < vt_rr_row(s);
    endcase
  endfunction

  function automatic void vt_rr_describe(mdc_timing_set s, string what);
    string side = "inside";
    if (!vt_rr_inside(s)) side = "outside";
    $display("NOTE %s %s: L %0d cycles (TICK %0d, REFIPB %0d), row %0d, close-out %0d, tpbR2pbR %0d, row without the close-out %0d, %s",
             vt_name, what, vt_rr_interval(s), vt_id_max(int'(s.tick), 1), s.refipb, vt_rr_row(s), vt_rr_close_out(s),
             s.tpbr2pbr, vt_rr_old_row(s), side);
  endfunction

  task automatic vt_test_rr_closeout();
    mdc_timing_set base = vt_ts[0].copy();
    mdc_timing_set s;
    vt_rr_point_t  points[$];
    bit            unmet_q;
    bit     [31:0] status;

    // The first point is taken at bring-up, the others by switches
    points.push_back('{0, 5, 10, VT_RR_AT_ROW, "tWTP, at the row"});
    points.push_back('{0, 7, 7, VT_RR_BELOW_ROW, "tWTP, one below the row"});
    points.push_back('{0, 5, 10, VT_RR_AT_ROW, "tWTP, back at the row"});
    points.push_back('{1, 4, 17, VT_RR_AT_ROW, "tWRA_ACT, at the row"});
    points.push_back('{1, 2, 19, VT_RR_AT_OLD_ROW, "tWRA_ACT, at the row without the close-out"});
    points.push_back('{1, 1, 67, VT_RR_BELOW_ROW, "tWRA_ACT, one below the row"});
    points.push_back('{1, 4, 17, VT_RR_AT_ROW, "tWRA_ACT, back at the row"});
    points.push_back('{2, 7, 11, VT_RR_BELOW_ROW, "tRDA_ACT, one below the row"});
    points.push_back('{2, 6, 13, VT_RR_AT_ROW, "tRDA_ACT, at the row"});
    points.push_back('{3, 1, 61, VT_RR_BELOW_ROW, "tpbR2pbR above the close-out, one below the row"});
    points.push_back('{3, 2, 31, VT_RR_AT_ROW, "tpbR2pbR above the close-out, at the row"});
    foreach (points[i])
      if (!vt_rr_placed(vt_rr_point(base, points[i]), points[i]))
        vt_fail($sformatf("point \"%s\" is not where its place puts it", points[i].what));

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
    vt_cycles(VT_RR_DWELL * vt_rr_interval(s));
    unmet_q = 1'b0;

    for (int i = 1; i < points.size(); i++) begin
      bit unmet;
      s     = vt_rr_point(base, points[i]);
      unmet = !vt_rr_inside(s);
      vt_rr_describe(s, points[i].what);
      if (unmet && vt_rr_old_inside(s))
        $display("NOTE %s %s: the row without the close-out holds, so the close-out alone puts L outside", vt_name,
                 points[i].what);
      vt_rr_switch(s);
      vt_rr_expect(unmet, unmet && !unmet_q, vt_rr_swap_at, points[i].what);
      vt_cycles(VT_RR_DWELL * vt_rr_interval(s));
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
  // Set 0 keeps tpbR2pbR at 54 cycles and is given a tWTP of 49, so the
  // close-out (tWTP + tRPpb, and tWRA_ACT 60) is 60 cycles and the row puts
  // L at 68 cycles, six cycles above the row without the close-out. One-cycle
  // ticks, REFIPB at the row, POSTPONE 1 and PULLIN 2. Phases of idle time,
  // which pulls refreshes in and moves the round order, alternate with reads
  // and writes on every bank of both channels. Rows come mostly from a few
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
    s.refipb   = vt_rr_row(s);
    if (8 * int'(s.refipb) < int'(s.trfcpb)) s.refipb = (s.trfcpb + 7) / 8;
    vt_ts[0] = s;
    vt_cfg.ctrl   = vt_id_bit(CTRL_REF_PB);
    vt_cfg.ref0   = {16'd0, 8'd32, 4'd2, 4'd1};
    vt_cfg.sched1 = {vt_cfg.sched1[31:2], pages[0]};
    vt_rr_dl_interval = vt_rr_interval(s);
    vt_rr_dl_postpone = int'(vt_cfg.ref0[3:0]);
    vt_rr_dl_limit    = 8 * vt_rr_dl_interval * (vt_rr_dl_postpone + 1);
    vt_rr_dl_reach    = vt_rr_close_out(s) + 8;
    if (vt_rr_close_out(s) <= int'(s.tpbr2pbr) || !vt_rr_inside(s) || vt_rr_interval(s) != vt_rr_row(s))
      vt_fail("the programming is not at the per-bank row with the close-out above tpbR2pbR");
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
      $display("RESULT %s channel %0d: tightest margin %0d cycles to the limit of %0d cycles (L %0d, close-out %0d)",
               vt_name, ch, vt_rr_dl_margin[ch], vt_rr_dl_limit, vt_rr_dl_interval, vt_rr_close_out(s));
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
  // Test list
  // ==========================================================================
  `VT_TEST("refpb_row_closeout",      400000, vt_test_rr_closeout())
  `VT_TEST("refpb_closeout_deadline", 800000, vt_test_rr_deadline())
