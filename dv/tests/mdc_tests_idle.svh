// ============================================================================
// mdc_tests_idle.svh : self-refresh idle time and refresh progress rows
// ============================================================================

  // ==========================================================================
  // Common steps
  // ==========================================================================
  // Fields of the progress report of section 12.8 (STATUS.PROG_UNMET and
  // IRQ_STATUS.PROG_UNMET_CHc, section 6.3)
  localparam int VT_ID_STATUS_PROG_UNMET_LSB = 18;
  localparam int VT_ID_IRQ_PROG_UNMET_CH0    = 12;

  // Channel-wide monitor, sampled at the falling edge, where the slot shows
  // the command of the next rising edge and the device models still hold
  // the state before it
  bit     vt_id_on;
  longint vt_id_traffic [2];
  longint vt_id_sre     [2];
  int     vt_id_ops     [2][32];
  longint vt_id_irq_rise;
  bit     vt_id_irq_q;
  longint vt_id_swap_at;
  bit     vt_id_swap_watch;
  bit     vt_id_clkm_seen;
  mdc_timing_set vt_id_next_set;

  function automatic bit [31:0] vt_id_bit(int n);
    return 32'd1 << n;
  endfunction

  function automatic void vt_id_reset_monitor();
    for (int ch = 0; ch < 2; ch++) begin
      vt_id_traffic[ch] = vt_cycle;
      vt_id_sre[ch]     = -1;
      for (int op = 0; op < 32; op++) vt_id_ops[ch][op] = 0;
    end
    vt_id_irq_rise   = -1;
    vt_id_irq_q      = irq;
    vt_id_swap_at    = -1;
    vt_id_swap_watch = 1'b0;
  endfunction

  always @(negedge clk) begin
    if (vt_id_on && rst_n) begin
      for (int ch = 0; ch < 2; ch++)
        if (phy_cmd_valid[ch]) begin
          automatic bit [4:0] op = phy_cmd_op[5*ch+:5];
          vt_id_ops[ch][op]++;
          if (op == MDC_OP_ACT || mdc_dev_model::is_col(op)) vt_id_traffic[ch] = vt_cycle;
          if (op == MDC_OP_SRE) vt_id_sre[ch] = vt_cycle;
        end
      if (irq && !vt_id_irq_q && vt_id_irq_rise < 0) vt_id_irq_rise = vt_cycle;
      vt_id_irq_q = irq;

      // The swap is the first cycle that sees clkm_ack low again, and the
      // device models take the new set from it (section 13.1)
      if (vt_id_swap_watch) begin
        if (clkm_ack) vt_id_clkm_seen = 1'b1;
        else if (vt_id_clkm_seen) begin
          vt_id_swap_at    = vt_cycle;
          vt_id_swap_watch = 1'b0;
          for (int ch = 0; ch < 2; ch++) vt_dev(ch).set_tset(0, vt_id_next_set);
        end
      end
    end
  end

  // The deadline check of the device models starts in the first cycle with
  // CTRL.REF_EN at 1 (section 12.6), which is the cycle after the APB access
  // phase that writes it
  bit     vt_id_ref_arm;
  bit     vt_id_ref_pb;
  int     vt_id_ref_postpone;
  int     vt_id_ref_pullin;

  always @(posedge clk) begin
    if (vt_id_ref_arm && rst_n && apb_psel && apb_penable && apb_pready && apb_pwrite &&
        apb_paddr[11:2] == REG_CTRL[11:2] && apb_pwdata[CTRL_REF_EN]) begin
      vt_id_ref_arm = 1'b0;
      for (int ch = 0; ch < 2; ch++)
        vt_dev(ch).start_refresh_check($time, vt_id_ref_pb, vt_id_ref_postpone, vt_id_ref_pullin);
    end
  end

  function automatic void vt_id_arm_refresh_check(bit per_bank, int postpone, int pullin);
    vt_id_ref_pb       = per_bank;
    vt_id_ref_postpone = postpone;
    vt_id_ref_pullin   = pullin;
    vt_id_ref_arm      = 1'b1;
  endfunction

  function automatic int vt_id_count(int ch, bit [4:0] op);
    return vt_id_ops[ch][op];
  endfunction

  // Bring-up on any set point without device commands. The devices start in
  // that set point with its table in FSP 0 and every bank closed, and
  // CTRL.BOOT_FSP is kept in every later write of CTRL.
  task automatic vt_id_bring_up(int sp);
    vt_use_bfm = 1'b1;
    vt_reset_pulse(16);
    for (int s = 0; s < MDC_NUM_FSP; s++) program_set(s, vt_ts[s]);
    for (int ch = 0; ch < 2; ch++) begin
      mdc_dev_model device = vt_dev(ch);
      device.set_active(sp);
      device.preload_mr(0, vt_ts[sp]);
      device.bank16    = vt_cfg.ctrl[CTRL_BANK16];
      device.refpb_faw = vt_cfg.ctrl[CTRL_REFPB_FAW];
    end
    u_clkm.set_point(2'(sp));
    vt_cfg.ctrl |= 32'(sp) << CTRL_BOOT_FSP_LSB;
    vt_program_cfg();
    vt_reg_wr(REG_CTRL, vt_cfg.ctrl | vt_id_bit(CTRL_SKIP_INIT) | vt_id_bit(CTRL_INIT_START));
    vt_wait_init(1000);
    g_phy[0].u_phy.check_mr_at_switch = 1'b1;
    g_phy[1].u_phy.check_mr_at_switch = 1'b1;
    g_phy[0].u_phy.fsp_at_last_switch = 0;
    g_phy[1].u_phy.fsp_at_last_switch = 0;
  endtask

  // Terms and rows of the progress condition of section 12.8, in
  // programmed values of a set. A CA occupancy of 0 counts as 1.
  function automatic int vt_id_max(int a, int b);
    return (a > b) ? a : b;
  endfunction

  // Close-out C of a forced REFAB, twice the all-bank close-out Cab of the
  // deadline rows and the join cycles
  function automatic int vt_id_close_out(mdc_timing_set s);
    int cab = vt_dr_wait(s) + int'(s.tppd) + vt_dr_precharge(s);
    return 2 * cab + 8;
  endfunction

  function automatic int vt_id_spacing(mdc_timing_set s);
    return int'(s.trfcab) + vt_id_close_out(s) + 8;
  endfunction

  function automatic int vt_id_column_spacing(mdc_timing_set s);
    int x = vt_id_max(vt_id_max(int'(s.tccdl), int'(s.twtrl)), vt_id_max(int'(s.trtw), vt_id_max(int'(s.rwin) + 1, 2)));
    return vt_id_max(x, vt_id_max(int'(s.ca_col), 1));
  endfunction

  function automatic int vt_id_act_to_column(mdc_timing_set s);
    return vt_id_max(vt_id_max(int'(s.trcd), vt_id_max(int'(s.ca_act), 1)), 2);
  endfunction

  function automatic int vt_id_first_column(mdc_timing_set s);
    int open_at = vt_id_max(vt_id_max(int'(s.trfcab), int'(s.tfaw)), int'(s.trc)) + vt_id_act_to_column(s);
    return vt_id_max(open_at, vt_id_column_spacing(s));
  endfunction

  function automatic int vt_id_row_cycle(mdc_timing_set s);
    return vt_id_max(vt_id_max(int'(s.tras + s.trppb), int'(s.trrd)), int'(s.tfaw));
  endfunction

  // All-bank rows for reads and for reads and writes
  function automatic int vt_id_read_row(mdc_timing_set s);
    return vt_id_close_out(s) + vt_id_first_column(s) + 8;
  endfunction

  function automatic int vt_id_write_row(mdc_timing_set s);
    return vt_id_close_out(s) + vt_id_first_column(s) + 2 * vt_id_row_cycle(s) + 20;
  endfunction

  // Largest batch K that the per-bank row for reads and writes accepts, or
  // -1 where the per-bank rows fail for any K
  function automatic int vt_id_pb_batch_limit(mdc_timing_set s);
    int spacing = vt_id_max(int'(s.tpbr2pbr), 1);
    int act_wait = vt_id_max(vt_id_max(int'(s.tpbr2act), int'(s.trrd)), int'(s.tfaw));
    int bus = 2 * vt_id_max(int'(s.ca_pre), 1) + vt_id_max(int'(s.ca_ref), 1);
    int fixed = vt_id_max(int'(s.trfcpb), int'(s.trc)) + act_wait + vt_id_act_to_column(s) + 2 * bus;
    if (spacing < act_wait + bus) return -1;
    return (7 * spacing - fixed) / vt_id_column_spacing(s) - 1;
  endfunction

  function automatic int vt_id_gap(mdc_timing_set s, int interval, int postpone);
    int step  = vt_id_spacing(s);
    int chain = ((postpone + 1) * interval + (interval - step) - 1) / (interval - step);
    return chain * step + 2 * interval;
  endfunction

  // tRCD lengthened until the read row lies margin cycles or more above the
  // all-bank deadline rows, at the TICK of the set
  function automatic void vt_id_read_row_above(mdc_timing_set s, int margin);
    int short = vt_dr_ab_need(s) + margin - vt_id_read_row(s);
    if (short > 0) s.trcd += short;
  endfunction

  function automatic bit [1:0] vt_id_field(bit [31:0] value, int lsb);
    return value[lsb+:2];
  endfunction

  // STATUS and IRQ_STATUS fields of the progress and deadline reports
  task automatic vt_id_expect_status(bit [1:0] prog, bit [1:0] ref_unmet, string what);
    bit [31:0] status;
    vt_reg_rd(REG_STATUS, status);
    $display("RESULT %s %s: STATUS.PROG_UNMET %b, STATUS.REF_UNMET %b at cycle %0d", vt_name, what,
             vt_id_field(status, VT_ID_STATUS_PROG_UNMET_LSB), vt_id_field(status, STATUS_REF_UNMET_LSB), vt_cycle);
    if (vt_id_field(status, VT_ID_STATUS_PROG_UNMET_LSB) != prog)
      vt_fail($sformatf("%s: STATUS.PROG_UNMET %b, %b expected (section 12.8)", what,
                        vt_id_field(status, VT_ID_STATUS_PROG_UNMET_LSB), prog));
    if (vt_id_field(status, STATUS_REF_UNMET_LSB) != ref_unmet)
      vt_fail($sformatf("%s: STATUS.REF_UNMET %b, %b expected (section 12.8)", what,
                        vt_id_field(status, STATUS_REF_UNMET_LSB), ref_unmet));
  endtask

  task automatic vt_id_expect_irq(bit [1:0] prog, string what);
    bit [31:0] irq_bits;
    vt_reg_rd(REG_IRQ_STATUS, irq_bits);
    $display("RESULT %s %s: IRQ_STATUS.PROG_UNMET %b, IRQ_STATUS.REF_UNMET %b", vt_name, what,
             vt_id_field(irq_bits, VT_ID_IRQ_PROG_UNMET_CH0), vt_id_field(irq_bits, IRQ_REF_UNMET_CH0));
    if (vt_id_field(irq_bits, VT_ID_IRQ_PROG_UNMET_CH0) != prog)
      vt_fail($sformatf("%s: IRQ_STATUS.PROG_UNMET %b, %b expected (section 6.3)", what,
                        vt_id_field(irq_bits, VT_ID_IRQ_PROG_UNMET_CH0), prog));
    if (vt_id_field(irq_bits, IRQ_REF_UNMET_CH0) != 2'b00)
      vt_fail($sformatf("%s: IRQ_STATUS.REF_UNMET %b with every deadline row met", what,
                        vt_id_field(irq_bits, IRQ_REF_UNMET_CH0)));
    vt_reg_wr(REG_IRQ_STATUS, vt_id_bit(VT_ID_IRQ_PROG_UNMET_CH0) | vt_id_bit(VT_ID_IRQ_PROG_UNMET_CH0 + 1) |
                              vt_id_bit(IRQ_REF_UNMET_CH0) | vt_id_bit(IRQ_REF_UNMET_CH1));
    vt_cycles(2);
    vt_id_irq_rise = -1;
  endtask

  // ==========================================================================
  // Self-refresh after idle time with refresh on
  // ==========================================================================
  // Each round sends a burst of traffic on every port, lets both channels
  // fall silent and waits for SRE on each. SRE must follow the last traffic
  // command of its channel within SR_IDLE + W of section 15.2, however many
  // refreshes, ZQ calibrations and MR4 reads go out in the silence. The
  // next round reads back what the earlier ones wrote. The device models
  // check every refresh deadline throughout, and the maintenance monitor
  // fails an SRE before SR_IDLE idle cycles or with a refresh owed. Pages
  // are left open, so every PRE for a queued entry comes before the ACT of
  // that entry, and the last ACT, RD, WR or MWR is the last traffic command.
  // REF_RATE holds 4 in every entry, so that the shortest interval L of
  // section 12.8 stays the programmed one with MR4 polling on, and the ZQ
  // and MR4 periods are longer than W, as the bound requires. Where W is not
  // shorter than the interval of the set or the periods, they are lengthened
  // to the first tick past W. At the lowest set point with ZQ and MR4 on, W
  // is 411 cycles against an interval of 390 and periods of 400.
  localparam int        VT_ID_SR_ROUNDS  = 5;
  localparam bit [31:0] VT_ID_RATE_FLAT  = 32'h4444_4444;
  localparam int        VT_ID_SR_PERIODS = 80;

  // W of section 15.2 in programmed values, all-bank mode
  function automatic int vt_id_sr_window(mdc_timing_set s, bit zq, bit mr4);
    int drain = int'((s.rdly + s.rwin > s.wdly) ? s.rdly + s.rwin : s.wdly) + 8;
    int exit_or_close = int'((s.tcke + s.txp > s.trpab) ? s.tcke + s.txp : s.trpab);
    int refresh = int'(s.trpab + s.trfcab) + vt_id_close_out(s) + 8;
    int zq_term = zq ? int'(s.tzqcal + s.tzqlat) + 8 : 0;
    int mr4_term = 0;
    if (mr4) mr4_term = (int'(s.tmrd) > int'(s.rdly + s.rwin) + 8) ? int'(s.tmrd) : int'(s.rdly + s.rwin) + 8;
    return drain + exit_or_close + 3 * refresh + zq_term + mr4_term + 16;
  endfunction

  task automatic vt_test_id_sr_idle(int sp, int sr_idle, bit calibration);
    mdc_timing_set s = vt_ts[sp];
    int            tick = (s.tick == 0) ? 1 : int'(s.tick);
    int            window = vt_id_sr_window(s, calibration, calibration);
    int            interval;
    int            bound = sr_idle + window;
    int            drain = int'((s.rdly + s.rwin > s.wdly) ? s.rdly + s.rwin : s.wdly) + 8;
    bit [31:0]     cal0 = VT_MT_CAL_RESET;
    bit [31:0]     ref1 = VT_MT_REF1_RESET;
    bit [31:0]     on = vt_id_bit(CTRL_PD_EN) | vt_id_bit(CTRL_SR_EN);
    int            worst [2];
    int            checked [2];
    int            silent_ref [2];
    int            silent_zq [2];
    int            silent_mrr [2];
    bit [31:0]     base = VT_MT_BASE;
    int            periods = VT_ID_SR_PERIODS;
    if (int'(s.refiab) * tick <= window) s.refiab = window / tick + 1;
    if (periods * tick <= window) periods = window / tick + 1;
    interval = int'(s.refiab) * tick;
    if (calibration) begin
      on |= vt_id_bit(CTRL_ZQ_EN);
      cal0 = {16'd10, 16'(periods)};
      ref1 = (VT_MT_REF1_RESET & ~32'hFFFF) | 32'(periods) | vt_id_bit(REF_MR4_EN);
    end
    vt_cfg.ctrl = '0;
    vt_id_bring_up(sp);
    vt_reg_wr(REG_REF_RATE, VT_ID_RATE_FLAT);
    vt_cfg.ctrl |= vt_id_bit(CTRL_REF_EN);
    vt_id_arm_refresh_check(1'b0, int'(vt_cfg.ref0[3:0]), int'(vt_cfg.ref0[7:4]));
    vt_mt_start(on, {16'(sr_idle), 16'd64}, VT_MT_PWR1_FREE, cal0, VT_MT_CAL_RESET, ref1);
    for (int ch = 0; ch < 2; ch++) vt_dev(ch).ref_rate = VT_ID_RATE_FLAT;

    // The maintenance monitor measures idle time from read data as well,
    // which MR4 results would restart, so the lower limit is checked here
    vt_mt_sr_idle = 0;
    vt_mt_pd_idle = 0;
    vt_id_reset_monitor();
    vt_id_on = 1'b1;
    $display("NOTE %s: set point %0d, refresh interval %0d cycles, SR_IDLE %0d, W %0d, entry bound %0d cycles%s", vt_name,
             sp, interval, sr_idle, window, bound,
             calibration ? $sformatf(", ZQ and MR4 every %0d ticks (%0d cycles)", periods, periods * tick) : "");
    if (window >= interval || (calibration && window >= periods * tick))
      vt_fail("W is not shorter than the refresh interval and the ZQ and MR4 periods, so section 15.2 gives no bound");
    worst      = '{0, 0};
    checked    = '{0, 0};
    silent_ref = '{0, 0};
    silent_zq  = '{0, 0};
    silent_mrr = '{0, 0};

    for (int round = 0; round < VT_ID_SR_ROUNDS; round++) begin
      int     ref_at [2];
      int     zq_at [2];
      int     mrr_at [2];
      int     debt_at [2];
      bit     entered [2];
      longint stop_at;

      // Traffic, with the earlier rounds' writes read back after the exit
      vt_mt_burst(2 + int'($urandom_range(6)), 65536);
      if (round > 0) for (int p = 0; p < MDC_NUM_PORTS; p++) vt_read_back(p, base + 32'(4096 * p), 2048);
      vt_wait_idle(200000, "traffic of the round");
      for (int ch = 0; ch < 2; ch++) begin
        ref_at[ch]  = vt_id_count(ch, MDC_OP_REFAB);
        zq_at[ch]   = vt_id_count(ch, MDC_OP_ZQS);
        mrr_at[ch]  = vt_id_count(ch, MDC_OP_MRR);
        debt_at[ch] = -1000;
        entered[ch] = 1'b0;
      end

      // Silence until SRE on both channels or past the bound. The debt
      // condition of section 15.2 is taken over the cycles in which the
      // idle time can reach SR_IDLE.
      stop_at = ((vt_id_traffic[0] > vt_id_traffic[1]) ? vt_id_traffic[0] : vt_id_traffic[1]) + longint'(bound) + 2;
      while (!(entered[0] && entered[1]) && vt_cycle <= stop_at) begin
        @(negedge clk);
        for (int ch = 0; ch < 2; ch++) begin
          if (vt_cycle >= vt_id_traffic[ch] + sr_idle && vt_cycle <= vt_id_traffic[ch] + sr_idle + drain &&
              vt_dev(ch).power_state != mdc_dev_model::PS_SELF_REFRESH && vt_mt_debt(ch) > debt_at[ch])
            debt_at[ch] = vt_mt_debt(ch);
          if (!entered[ch] && vt_id_sre[ch] > vt_id_traffic[ch]) entered[ch] = 1'b1;
        end
      end
      for (int ch = 0; ch < 2; ch++) begin
        int gap = int'(vt_id_sre[ch] - vt_id_traffic[ch]);
        int refs = vt_id_count(ch, MDC_OP_REFAB) - ref_at[ch];
        int zqs = vt_id_count(ch, MDC_OP_ZQS) - zq_at[ch];
        int mrrs = vt_id_count(ch, MDC_OP_MRR) - mrr_at[ch];
        if (debt_at[ch] > 0) begin
          $display("NOTE %s round %0d channel %0d: debt %0d when the idle time reached SR_IDLE, so the bound does not apply",
                   vt_name, round, ch, debt_at[ch]);
          continue;
        end
        checked[ch]++;
        if (!entered[ch]) begin
          vt_fail($sformatf("round %0d: channel %0d did not enter self-refresh within %0d cycles of its last traffic command at cycle %0d, after %0d REFAB, %0d ZQS and %0d MRR (section 15.2)",
                            round, ch, bound, vt_id_traffic[ch], refs, zqs, mrrs));
          continue;
        end
        $display("RESULT %s round %0d channel %0d: SRE %0d cycles after the last traffic command (bound %0d), %0d REFAB, %0d ZQS and %0d MRR in the silence",
                 vt_name, round, ch, gap, bound, refs, zqs, mrrs);
        if (gap > worst[ch]) worst[ch] = gap;
        if (gap > bound)
          vt_fail($sformatf("round %0d: channel %0d SRE at cycle %0d, %0d cycles after its last traffic command, bound %0d (section 15.2)",
                            round, ch, vt_id_sre[ch], gap, bound));
        if (gap < sr_idle)
          vt_fail($sformatf("round %0d: channel %0d SRE at cycle %0d, only %0d cycles after its last traffic command, SR_IDLE %0d (section 15)",
                            round, ch, vt_id_sre[ch], gap, sr_idle));
        if (refs > 0) silent_ref[ch]++;
        if (zqs > 0) silent_zq[ch]++;
        if (mrrs > 0) silent_mrr[ch]++;
      end

      // Residence over one to three refresh intervals, then the next round
      // wakes the channels
      vt_cycles(int'($urandom_range(3 * interval, interval)));
    end

    // Exit and read back of every round's region
    for (int p = 0; p < MDC_NUM_PORTS; p++) vt_read_back(p, base + 32'(4096 * p), 2048);
    vt_mt_burst(2, 65536);
    vt_wait_idle(200000, "traffic after the last exit");
    vt_mt_report(vt_name);
    for (int ch = 0; ch < 2; ch++) begin
      $display("RESULT %s channel %0d: %0d of %0d rounds checked, longest entry %0d cycles against %0d, rounds with REFAB, ZQS and MRR in the silence %0d, %0d and %0d",
               vt_name, ch, checked[ch], VT_ID_SR_ROUNDS, worst[ch], bound, silent_ref[ch], silent_zq[ch],
               silent_mrr[ch]);
      if (checked[ch] < VT_ID_SR_ROUNDS - 1)
        vt_fail($sformatf("channel %0d: only %0d rounds met the debt condition of section 15.2", ch, checked[ch]));
      if (silent_ref[ch] == 0)
        vt_fail($sformatf("channel %0d: no refresh went out between the last traffic command and SRE, so the idle time was not tested against one",
                          ch));
      if (calibration && (silent_zq[ch] == 0 || silent_mrr[ch] == 0))
        vt_fail($sformatf("channel %0d: no ZQ calibration or no MR4 read went out in the silence before SRE", ch));
      if (vt_mt_count(ch, MDC_OP_SRX) == 0) vt_fail($sformatf("channel %0d never left self-refresh", ch));
    end
    vt_id_on = 1'b0;
    vt_finish();
  endtask

  // ==========================================================================
  // Swap of set 0 for a copy with a new refresh interval
  // ==========================================================================
  // A commit of the active set takes effect at the next switch, which may
  // target the same set point (section 5.5). The device models take the new
  // interval at the swap.
  localparam int VT_ID_PU_LATE = 30;

  task automatic vt_id_pu_switch(int interval);
    mdc_timing_set s = vt_ts[0].copy();
    int            n;
    s.refiab = interval;
    s.pack();
    for (int w = 0; w < TSET_WORDS; w++) vt_reg_wr(REG_TSET_SHADOW + 12'(4 * w), s.words[w]);
    vt_reg_wr(REG_COMMIT, 32'd1);
    vt_id_next_set   = s;
    vt_id_clkm_seen  = 1'b0;
    vt_id_swap_at    = -1;
    vt_id_swap_watch = 1'b1;
    vt_id_irq_rise   = -1;
    vt_reg_wr(REG_FSP_SWITCH, 32'd0);
    for (n = 0; n < 200000 && vt_id_swap_at < 0; n++) @(negedge clk);
    if (vt_id_swap_at < 0) begin
      vt_fail($sformatf("the switch to the interval of %0d cycles did not swap within %0d cycles", interval, n));
      $fatal(1, "%s: switch did not finish", vt_name);
    end
    vt_ts[0] = s;
    $display("NOTE %s: set 0 with an interval of %0d cycles swapped in at cycle %0d", vt_name, interval, vt_id_swap_at);
    while (vt_cycle < vt_id_swap_at + longint'(VT_ID_PU_LATE)) @(negedge clk);
  endtask

  task automatic vt_id_pu_wait_done(string what);
    bit [31:0] status;
    int        n = 0;
    do begin
      vt_reg_rd(REG_STATUS, status);
      n++;
    end while (status[STATUS_SWITCH_BUSY] && n < 20000);
    if (status[STATUS_SWITCH_BUSY]) vt_fail($sformatf("%s: STATUS.SWITCH_BUSY still set", what));
  endtask

  // The interrupt must have risen within 30 cycles of the given cycle. The
  // one cycle allowed beyond is the input register of clkm_ack or the APB
  // access, depending on the change.
  function automatic void vt_id_pu_rise(longint from, string what);
    $display("RESULT %s %s: irq rose at cycle %0d, %0d cycles after cycle %0d", vt_name, what, vt_id_irq_rise,
             vt_id_irq_rise - from, from);
    if (vt_id_irq_rise < 0) vt_fail($sformatf("%s: irq did not rise for IRQ_STATUS.PROG_UNMET", what));
    else if (vt_id_irq_rise - from > longint'(VT_ID_PU_LATE) + 1)
      vt_fail($sformatf("%s: irq rose %0d cycles after the change, more than %0d (section 12.8)", what,
                        vt_id_irq_rise - from, VT_ID_PU_LATE));
  endfunction

  // ==========================================================================
  // Progress rows of the all-bank programming condition
  // ==========================================================================
  // One-cycle ticks with POSTPONE 2, PULLIN 1 and UPD_WIN 1 (POSTPONE 4 and
  // UPD_WIN 3 in ref_prog_unmet, whose update windows last over two of its
  // shorter intervals), and update windows on the two channels in turn.
  // tRCD would be lengthened where the all-bank row for reads fell below the
  // deadline rows, but at the top set point the read row (303 cycles) lies
  // above them (254 cycles) and tRCD keeps its 11 cycles. The interval is
  // first that read row, which is outside the row for reads and writes, so
  // STATUS.PROG_UNMET reads 1 there. Each
  // channel holds one single-chunk read at a time (port 0 on channel 0, port
  // 2 on channel 1), so a read that waits waits for its own RD, and every
  // read must complete within G of section 12.8, plus the cycles in which an
  // update window of either channel was requested or open, plus its read
  // latency and a fixed 64 cycles for the port front end and read return.
  // The active set is then swapped for a copy at the row for reads and
  // writes (389 cycles), where PROG_UNMET must read 0 within 30 cycles of the
  // swap. Under reads and writes on both channels every span without a
  // column command on a channel with work queued and no window requested or
  // open is checked against G at that interval.
  localparam int VT_ID_PR_ROUNDS  = 3;
  localparam int VT_ID_PR_WINDOWS = 4;
  localparam int VT_ID_PR_FIXED   = 64;

  bit            vt_id_pr_on;
  mdc_axi_txn    vt_id_pr_read [2];
  int            vt_id_pr_exempt [2];
  int            vt_id_pr_bound;
  int            vt_id_pr_worst;
  int            vt_id_pr_reads;
  int            vt_id_pr_after_window;
  longint        vt_id_pr_window_end;

  // Column-command gap of the mixed part
  bit            vt_id_cg_on;
  int            vt_id_cg_gap;
  longint        vt_id_cg_last [2];
  longint        vt_id_cg_worst [2];
  longint        vt_id_cg_run [2];
  longint        vt_id_cg_cover [2];
  bit            vt_id_cg_failed [2];

  always @(negedge clk) begin
    if (rst_n) begin
      automatic bit exempt = (phy_upd_req != 2'b00) || (phy_upd_ack != 2'b00);
      if (vt_id_pr_on) begin
        if (exempt) vt_id_pr_window_end = vt_cycle;
        for (int ch = 0; ch < 2; ch++)
          if (vt_id_pr_read[ch] != null && !vt_id_pr_read[ch].done && exempt) vt_id_pr_exempt[ch]++;
      end
      if (vt_id_cg_on)
        for (int ch = 0; ch < 2; ch++) begin
          automatic bit column = phy_cmd_valid[ch] && mdc_dev_model::is_col(phy_cmd_op[5*ch+:5]);
          automatic bit queued = !get_agent(2 * ch).idle() || !get_agent(2 * ch + 1).idle();
          if (queued && !exempt) begin
            vt_id_cg_run[ch]++;
            if (vt_id_cg_run[ch] > vt_id_cg_cover[ch]) vt_id_cg_cover[ch] = vt_id_cg_run[ch];
          end else vt_id_cg_run[ch] = 0;
          if (column || exempt || !queued) vt_id_cg_last[ch] = vt_cycle;
          else begin
            if (vt_cycle - vt_id_cg_last[ch] > vt_id_cg_worst[ch]) vt_id_cg_worst[ch] = vt_cycle - vt_id_cg_last[ch];
            if (vt_cycle - vt_id_cg_last[ch] > vt_id_cg_gap && !vt_id_cg_failed[ch]) begin
              vt_id_cg_failed[ch] = 1'b1;
              vt_fail($sformatf("channel %0d issued no column command from cycle %0d to %0d with work queued, more than G = %0d (section 12.8)",
                                ch, vt_id_cg_last[ch], vt_cycle, vt_id_cg_gap));
            end
          end
        end
    end
  end

  // Keep one read in flight per channel and check each one that completed
  task automatic vt_id_pr_step();
    for (int ch = 0; ch < 2; ch++) begin
      mdc_axi_txn t = vt_id_pr_read[ch];
      if (t != null && t.done) begin
        int took = int'(t.t_resp - t.t_addr);
        int allowed = vt_id_pr_bound + vt_id_pr_exempt[ch];
        vt_id_pr_reads++;
        if (took - vt_id_pr_exempt[ch] > vt_id_pr_worst) vt_id_pr_worst = took - vt_id_pr_exempt[ch];
        if (vt_id_pr_exempt[ch] > 0 ||
            (vt_id_pr_window_end >= 0 && t.t_addr <= vt_id_pr_window_end + 2 * longint'(vt_ts[0].refiab)))
          vt_id_pr_after_window++;
        if (took > allowed)
          vt_fail($sformatf("channel %0d %s took %0d cycles, %0d of them in update windows, bound %0d (section 12.8)",
                            ch, t.describe(), took, vt_id_pr_exempt[ch], allowed));
        t = null;
      end
      if (t == null) begin
        t = vt_rv_read(2 * ch, ch, 4'($urandom_range(15)), 16'($urandom_range(900)), 6'($urandom_range(63)), 1 + ch);
        vt_id_pr_exempt[ch] = 0;
      end
      vt_id_pr_read[ch] = t;
    end
    @(negedge clk);
  endtask

  // Reads on ports 0 and 2 and writes on ports 1 and 3, at most 4
  // outstanding on each port, one channel per pair of ports
  task automatic vt_id_cg_step();
    for (int p = 0; p < MDC_NUM_PORTS; p++)
      if (get_agent(p).outstanding() < 4) begin
        if (p % 2 == 0)
          void'(vt_rv_read(p, p / 2, 4'($urandom_range(15)), 16'($urandom_range(900)), 6'($urandom_range(63)), 3));
        else
          void'(vt_rv_write(p, p / 2, 4'($urandom_range(15)), 16'($urandom_range(900)), 6'($urandom_range(63)), 4));
      end
    @(negedge clk);
  endtask

  task automatic vt_id_pr_request_update(int w);
    if (w % 2 == 0) g_phy[0].u_phy.request_update(250 + 50 * (w % 4));
    else g_phy[1].u_phy.request_update(250 + 50 * (w % 4));
  endtask

  function automatic bit vt_id_update_busy();
    return phy_upd_req != 2'b00 || phy_upd_ack != 2'b00 || g_phy[0].u_phy.upd_pending || g_phy[1].u_phy.upd_pending;
  endfunction

  task automatic vt_test_id_ref_prog_row();
    mdc_timing_set s;
    int            row;
    int            mixed_row;
    int            gap;
    int            windows = 0;
    longint        enabled_at;
    vt_cfg.ctrl = '0;
    vt_cfg.ref0 = 32'h0000_2012;
    s = vt_ts[0];
    s.tick = 1;
    vt_id_read_row_above(s, 0);
    row       = vt_id_read_row(s);
    mixed_row = vt_id_write_row(s);
    s.refiab  = row;
    vt_ts[0]  = s;
    gap = vt_id_gap(s, row, int'(vt_cfg.ref0[3:0]));
    vt_id_pr_bound = gap + vt_read_latency() + VT_ID_PR_FIXED;
    vt_bring_up();
    vt_reg_wr(REG_MAINT_WIN, 32'h0001_0101);
    vt_reg_wr(REG_IRQ_ENABLE, vt_id_bit(VT_ID_IRQ_PROG_UNMET_CH0) | vt_id_bit(VT_ID_IRQ_PROG_UNMET_CH0 + 1));
    vt_id_reset_monitor();
    vt_id_on = 1'b1;
    vt_cfg.ctrl = vt_id_bit(CTRL_REF_EN);
    vt_id_arm_refresh_check(1'b0, 2, 1);
    vt_reg_wr(REG_CTRL, vt_cfg.ctrl | vt_id_bit(CTRL_SKIP_INIT));
    enabled_at = vt_cycle;
    vt_cycles(VT_ID_PU_LATE);
    vt_id_pu_rise(enabled_at, "REF_EN at the read row");
    $display("NOTE %s: read row %0d cycles (C %0d, F %0d, tRCD %0d), deadline rows %0d, row for reads and writes %0d (R %0d), G %0d at the read row, read bound %0d plus window cycles",
             vt_name, row, vt_id_close_out(s), vt_id_first_column(s), s.trcd, vt_dr_ab_need(s), mixed_row,
             vt_id_row_cycle(s), gap, vt_id_pr_bound);
    vt_id_expect_status(2'b11, 2'b00, "at the read row");
    vt_id_expect_irq(2'b11, "at the read row");

    // Reads alone at the read row
    vt_id_pr_read         = '{null, null};
    vt_id_pr_exempt       = '{0, 0};
    vt_id_pr_worst        = 0;
    vt_id_pr_reads        = 0;
    vt_id_pr_after_window = 0;
    vt_id_pr_window_end   = -1;
    vt_id_pr_on           = 1'b1;
    for (int round = 0; round < VT_ID_PR_ROUNDS; round++) begin
      for (int w = 0; w < VT_ID_PR_WINDOWS; w++) begin
        longint stop_at = vt_cycle + 4 * row;
        vt_id_pr_request_update(w);
        while (vt_cycle < stop_at) begin
          vt_id_pr_step();
          if (phy_upd_ack != 2'b00) windows++;
        end
      end
      while (vt_id_update_busy()) vt_id_pr_step();
      for (longint stop_at = vt_cycle + 2 * longint'(gap); vt_cycle < stop_at;) vt_id_pr_step();
      $display("RESULT %s round %0d: %0d reads so far, longest %0d cycles outside windows", vt_name, round,
               vt_id_pr_reads, vt_id_pr_worst);
    end
    for (int n = 0; n < vt_id_pr_bound + 1000 && !(vt_id_pr_read[0].done && vt_id_pr_read[1].done); n++)
      @(negedge clk);
    for (int ch = 0; ch < 2; ch++)
      if (!vt_id_pr_read[ch].done) vt_fail($sformatf("channel %0d: the last read did not complete", ch));
    vt_id_pr_on = 1'b0;
    vt_id_expect_status(2'b11, 2'b00, "after the windows at the read row");
    $display("RESULT %s: %0d reads, %0d within two intervals of a window or in one, longest %0d cycles outside windows against %0d, %0d window cycles",
             vt_name, vt_id_pr_reads, vt_id_pr_after_window, vt_id_pr_worst, vt_id_pr_bound, windows);
    if (windows == 0) vt_fail("no update window opened, so the refresh debt was never built up");
    if (vt_id_pr_after_window < 8) vt_fail("fewer than 8 reads met the debt left by a window");

    // Reads and writes at the row for reads and writes
    vt_id_pu_switch(mixed_row);
    vt_id_expect_status(2'b00, 2'b00, "at the row for reads and writes");
    vt_id_pu_wait_done("switch to the row for reads and writes");
    s   = vt_ts[0];
    gap = vt_id_gap(s, mixed_row, int'(vt_cfg.ref0[3:0]));
    $display("NOTE %s: G %0d at the row for reads and writes", vt_name, gap);
    vt_id_cg_gap    = gap;
    vt_id_cg_last   = '{vt_cycle, vt_cycle};
    vt_id_cg_worst  = '{0, 0};
    vt_id_cg_run    = '{0, 0};
    vt_id_cg_failed = '{1'b0, 1'b0};
    vt_id_cg_on     = 1'b1;
    windows = 0;
    for (int round = 0; round < VT_ID_PR_ROUNDS; round++) begin
      for (int w = 0; w < VT_ID_PR_WINDOWS; w++) begin
        longint stop_at = vt_cycle + 4 * mixed_row;
        vt_id_pr_request_update(w);
        while (vt_cycle < stop_at) begin
          vt_id_cg_step();
          if (phy_upd_ack != 2'b00) windows++;
        end
      end
      while (vt_id_update_busy()) vt_id_cg_step();
      vt_id_cg_cover = '{0, 0};
      for (longint stop_at = vt_cycle + 2 * longint'(gap); vt_cycle < stop_at;) vt_id_cg_step();
      $display("RESULT %s mixed round %0d: work queued outside windows for %0d and %0d cycles, longest span without a column command so far %0d and %0d",
               vt_name, round, vt_id_cg_cover[0], vt_id_cg_cover[1], vt_id_cg_worst[0], vt_id_cg_worst[1]);
      for (int ch = 0; ch < 2; ch++)
        if (vt_id_cg_cover[ch] <= longint'(gap))
          vt_fail($sformatf("mixed round %0d: channel %0d held work outside the windows for only %0d cycles, so G = %0d was not exercised",
                            round, ch, vt_id_cg_cover[ch], gap));
    end
    vt_wait_idle(8 * gap + 256, "reads and writes after the last stretch");
    vt_id_cg_on = 1'b0;
    vt_id_expect_status(2'b00, 2'b00, "after the windows at the row for reads and writes");
    vt_id_expect_irq(2'b00, "after the windows at the row for reads and writes");
    $display("RESULT %s mixed: longest span without a column command %0d and %0d cycles against G %0d, %0d window cycles",
             vt_name, vt_id_cg_worst[0], vt_id_cg_worst[1], gap, windows);
    if (windows == 0) vt_fail("no update window opened in the mixed part");
    vt_id_on = 1'b0;
    vt_finish();
  endtask

  // ==========================================================================
  // All-bank programming between the deadline row and the progress rows
  // ==========================================================================
  // The interval starts at the deadline rows (254 cycles at the top set
  // point) with the programming of the progress test. tRCD would be
  // lengthened where the read row lay less than 16 cycles above the deadline
  // rows, but at the top set point it lies 49 cycles above them with tRCD at
  // 11 cycles. The active set is then swapped for copies of itself with
  // intervals of 303 (read row), 389 (row for reads and writes), 302 and 389
  // cycles. Below the row for reads
  // and writes STATUS.PROG_UNMET must read 1 on both channels, raising its
  // event within 30 cycles when it rises, and STATUS.REF_UNMET must read 0.
  // Reads below the read row may wait without bound, so only the deadlines
  // are checked under the update windows there. At the read row the reads
  // left queued must complete, with no writes queued, and at the row for
  // reads and writes PROG_UNMET must read 0 within 30 cycles of the swap.
  localparam int VT_ID_PU_WINDOWS = 16;

  // Update windows in turn with up to 8 reads outstanding on ports 0 and 2
  task automatic vt_id_pu_windows(int interval, int count);
    for (int w = 0; w < count; w++) begin
      longint stop_at = vt_cycle + 4 * interval;
      vt_id_pr_request_update(w);
      while (vt_cycle < stop_at) begin
        if (get_agent(0).outstanding() < 8)
          void'(vt_rv_read(0, 0, 4'($urandom_range(15)), 16'($urandom_range(900)), 6'($urandom_range(63)), 1));
        if (get_agent(2).outstanding() < 8)
          void'(vt_rv_read(2, 1, 4'($urandom_range(15)), 16'($urandom_range(900)), 6'($urandom_range(63)), 2));
        @(negedge clk);
      end
    end
    while (vt_id_update_busy()) @(negedge clk);
  endtask

  task automatic vt_test_id_ref_prog_unmet();
    mdc_timing_set s;
    int            deadline_row;
    int            row;
    int            mixed_row;
    int            gap;
    longint        enabled_at;
    vt_cfg.ctrl = '0;
    vt_cfg.ref0 = 32'h0000_2014;
    s = vt_ts[0];
    s.tick = 1;
    vt_id_read_row_above(s, 16);
    deadline_row = vt_dr_ab_need(s);
    row          = vt_id_read_row(s);
    mixed_row    = vt_id_write_row(s);
    gap          = vt_id_gap(s, mixed_row, int'(vt_cfg.ref0[3:0]));
    if (vt_id_gap(s, row, int'(vt_cfg.ref0[3:0])) > gap) gap = vt_id_gap(s, row, int'(vt_cfg.ref0[3:0]));
    s.refiab = deadline_row;
    vt_ts[0] = s;
    vt_bring_up();
    vt_reg_wr(REG_MAINT_WIN, 32'h0003_0101);
    vt_reg_wr(REG_IRQ_ENABLE, vt_id_bit(VT_ID_IRQ_PROG_UNMET_CH0) | vt_id_bit(VT_ID_IRQ_PROG_UNMET_CH0 + 1));
    vt_id_reset_monitor();
    vt_id_on = 1'b1;
    $display("NOTE %s: deadline rows %0d cycles, read row %0d (tRCD %0d), row for reads and writes %0d, longest G %0d",
             vt_name, deadline_row, row, s.trcd, mixed_row, gap);

    // Refresh on at the deadline row
    vt_cfg.ctrl = vt_id_bit(CTRL_REF_EN);
    vt_id_arm_refresh_check(1'b0, int'(vt_cfg.ref0[3:0]), int'(vt_cfg.ref0[7:4]));
    vt_id_irq_rise = -1;
    vt_reg_wr(REG_CTRL, vt_cfg.ctrl | vt_id_bit(CTRL_SKIP_INIT));
    enabled_at = vt_cycle;
    vt_cycles(VT_ID_PU_LATE);
    vt_id_pu_rise(enabled_at, "REF_EN at the deadline row");
    vt_id_expect_status(2'b11, 2'b00, "at the deadline row");
    vt_id_expect_irq(2'b11, "at the deadline row");
    vt_id_pu_windows(deadline_row, VT_ID_PU_WINDOWS);
    vt_id_expect_status(2'b11, 2'b00, "after the windows at the deadline row");

    // Read row: still outside the condition, and the queued reads progress
    vt_id_pu_switch(row);
    vt_id_expect_status(2'b11, 2'b00, "at the read row");
    vt_id_pu_wait_done("switch to the read row");
    vt_wait_idle(8 * gap + 256, "reads left queued, at the read row");
    vt_id_expect_irq(2'b00, "at the read row");

    // Row for reads and writes
    vt_id_pu_switch(mixed_row);
    vt_id_expect_status(2'b00, 2'b00, "at the row for reads and writes");
    vt_id_pu_wait_done("switch to the row for reads and writes");

    // One cycle below the read row
    vt_id_pu_switch(row - 1);
    vt_id_pu_rise(vt_id_swap_at, "swap to one cycle below the read row");
    vt_id_expect_status(2'b11, 2'b00, "one cycle below the read row");
    vt_id_expect_irq(2'b11, "one cycle below the read row");
    vt_id_pu_wait_done("switch below the read row");
    vt_id_pu_windows(row - 1, VT_ID_PU_WINDOWS / 2);
    vt_id_expect_status(2'b11, 2'b00, "after the windows below the read row");

    // Back inside
    vt_id_pu_switch(mixed_row);
    vt_id_expect_status(2'b00, 2'b00, "back at the row for reads and writes");
    vt_id_pu_wait_done("switch back to the row for reads and writes");
    vt_wait_idle(8 * gap + 256, "reads left queued, at the row for reads and writes");
    vt_id_expect_irq(2'b00, "back at the row for reads and writes");
    vt_id_on = 1'b0;
    vt_finish();
  endtask

  // ==========================================================================
  // All-bank close-out below the row for reads and writes
  // ==========================================================================
  // One-cycle ticks at the top set point with POSTPONE 2, PULLIN 1, every
  // MAINT_WIN field at 1, and TXQ_CFG.STARVE, BATCH_MIN and BATCH_MAX at
  // their nonzero defaults. The intervals from 314 cycles to one below the row for
  // reads and writes (389 cycles) are inside the deadline rows and outside
  // the progress condition. 314 cycles is the row that a close-out of 41
  // cycles would give, a PREA of one channel without the auto-precharge,
  // tPPD and join waits that C counts. Refresh is enabled at 314 cycles,
  // and the active set is then swapped for copies at a random interval in
  // between, at 388, at 389, back at 388 and at 389 again. Below the row
  // STATUS.PROG_UNMET must read 1 on both channels, with its event raised
  // within 30 cycles of each rise, and at the row it must read 0 within 30
  // cycles of the swap. STATUS.REF_UNMET must read 0 throughout. Reads and
  // writes run on both channels at every interval, and at the row the work
  // left queued must complete within 8 G.
  localparam int VT_ID_AC_FORMER_ROW = 314;
  localparam int VT_ID_AC_TOP_ROW    = 389;

  // Reads and writes on both channels for a few intervals
  task automatic vt_id_ac_traffic(int interval);
    for (longint stop_at = vt_cycle + longint'($urandom_range(12 * interval, 6 * interval)); vt_cycle < stop_at;)
      vt_id_cg_step();
  endtask

  task automatic vt_test_id_ab_prog_closeout();
    mdc_timing_set s;
    int            mixed_row;
    int            between;
    int            gap;
    int            columns [2];
    int            refreshes [2];
    bit     [31:0] txq_cfg;
    bit     [31:0] sched0;
    longint        enabled_at;
    vt_cfg.ctrl = '0;
    vt_cfg.ref0 = 32'h0000_2012;
    s = vt_ts[0];
    s.tick = 1;
    mixed_row = vt_id_write_row(s);
    between   = int'($urandom_range(mixed_row - 2, VT_ID_AC_FORMER_ROW + 1));
    gap       = vt_id_gap(s, mixed_row, int'(vt_cfg.ref0[3:0]));
    s.refiab  = VT_ID_AC_FORMER_ROW;
    vt_ts[0]  = s;
    $display("NOTE %s: C %0d, S %0d, deadline rows %0d, read row %0d, row for reads and writes %0d, G %0d there, intervals %0d, %0d, %0d and %0d cycles",
             vt_name, vt_id_close_out(s), vt_id_spacing(s), vt_dr_ab_need(s), vt_id_read_row(s), mixed_row, gap,
             VT_ID_AC_FORMER_ROW, between, mixed_row - 1, mixed_row);
    if (mixed_row != VT_ID_AC_TOP_ROW || !vt_dr_ab_inside(s)) begin
      vt_fail($sformatf("the row for reads and writes is %0d cycles, not %0d, or %0d cycles is outside the deadline rows (section 12.8)",
                        mixed_row, VT_ID_AC_TOP_ROW, VT_ID_AC_FORMER_ROW));
      vt_finish();
    end
    vt_bring_up();
    vt_reg_wr(REG_MAINT_WIN, 32'h0001_0101);
    vt_reg_wr(REG_IRQ_ENABLE, vt_id_bit(VT_ID_IRQ_PROG_UNMET_CH0) | vt_id_bit(VT_ID_IRQ_PROG_UNMET_CH0 + 1));
    vt_reg_rd(REG_TXQ_CFG, txq_cfg);
    vt_reg_rd(REG_SCHED0, sched0);
    $display("RESULT %s: TXQ_CFG.STARVE %0d, SCHED0.BATCH_MIN %0d, SCHED0.BATCH_MAX %0d", vt_name,
             txq_cfg[TXQ_STARVE_LSB+:TXQ_STARVE_W], sched0[SCHED_BATCH_MIN_LSB+:SCHED_CNT_W],
             sched0[SCHED_BATCH_MAX_LSB+:SCHED_CNT_W]);
    if (txq_cfg[TXQ_STARVE_LSB+:TXQ_STARVE_W] == 0 || sched0[SCHED_BATCH_MIN_LSB+:SCHED_CNT_W] == 0 ||
        sched0[SCHED_BATCH_MAX_LSB+:SCHED_CNT_W] == 0)
      vt_fail("STARVE, BATCH_MIN or BATCH_MAX reads 0, so the last row of the progress condition fails as well");
    vt_id_reset_monitor();
    vt_id_on = 1'b1;

    // Refresh on at 314 cycles
    vt_cfg.ctrl = vt_id_bit(CTRL_REF_EN);
    vt_id_arm_refresh_check(1'b0, int'(vt_cfg.ref0[3:0]), int'(vt_cfg.ref0[7:4]));
    vt_id_irq_rise = -1;
    vt_reg_wr(REG_CTRL, vt_cfg.ctrl | vt_id_bit(CTRL_SKIP_INIT));
    enabled_at = vt_cycle;
    vt_cycles(VT_ID_PU_LATE);
    vt_id_pu_rise(enabled_at, $sformatf("REF_EN at %0d cycles", VT_ID_AC_FORMER_ROW));
    vt_id_expect_status(2'b11, 2'b00, $sformatf("at %0d cycles", VT_ID_AC_FORMER_ROW));
    vt_id_expect_irq(2'b11, $sformatf("at %0d cycles", VT_ID_AC_FORMER_ROW));
    vt_id_ac_traffic(VT_ID_AC_FORMER_ROW);
    vt_id_expect_status(2'b11, 2'b00, $sformatf("after traffic at %0d cycles", VT_ID_AC_FORMER_ROW));

    // Inside the band
    vt_id_pu_switch(between);
    vt_id_expect_status(2'b11, 2'b00, $sformatf("at %0d cycles", between));
    vt_id_pu_wait_done($sformatf("switch to %0d cycles", between));
    vt_id_ac_traffic(between);
    vt_id_expect_irq(2'b00, $sformatf("at %0d cycles", between));

    vt_id_pu_switch(mixed_row - 1);
    vt_id_expect_status(2'b11, 2'b00, "one cycle below the row for reads and writes");
    vt_id_pu_wait_done("switch to one cycle below the row for reads and writes");
    vt_id_ac_traffic(mixed_row - 1);
    vt_id_expect_irq(2'b00, "one cycle below the row for reads and writes");

    // At the row, below it once more, and back
    vt_id_pu_switch(mixed_row);
    vt_id_expect_status(2'b00, 2'b00, "at the row for reads and writes");
    vt_id_pu_wait_done("switch to the row for reads and writes");
    vt_id_ac_traffic(mixed_row);
    vt_id_expect_irq(2'b00, "at the row for reads and writes");

    vt_id_pu_switch(mixed_row - 1);
    vt_id_pu_rise(vt_id_swap_at, "swap to one cycle below the row for reads and writes");
    vt_id_expect_status(2'b11, 2'b00, "back one cycle below the row for reads and writes");
    vt_id_expect_irq(2'b11, "back one cycle below the row for reads and writes");
    vt_id_pu_wait_done("switch back below the row for reads and writes");
    vt_id_ac_traffic(mixed_row - 1);

    vt_id_pu_switch(mixed_row);
    vt_id_expect_status(2'b00, 2'b00, "back at the row for reads and writes");
    vt_id_pu_wait_done("switch back to the row for reads and writes");
    vt_id_ac_traffic(mixed_row);
    vt_wait_idle(8 * gap + 256, "reads and writes left queued, at the row for reads and writes");
    vt_id_expect_status(2'b00, 2'b00, "after the traffic at the row for reads and writes");
    vt_id_expect_irq(2'b00, "after the traffic at the row for reads and writes");

    // The channels were not idle
    for (int ch = 0; ch < 2; ch++) begin
      columns[ch]   = vt_id_count(ch, MDC_OP_RD) + vt_id_count(ch, MDC_OP_WR) + vt_id_count(ch, MDC_OP_MWR);
      refreshes[ch] = vt_id_count(ch, MDC_OP_REFAB);
      $display("RESULT %s channel %0d: %0d RD, %0d WR and MWR, %0d REFAB", vt_name, ch, vt_id_count(ch, MDC_OP_RD),
               vt_id_count(ch, MDC_OP_WR) + vt_id_count(ch, MDC_OP_MWR), refreshes[ch]);
      if (vt_id_count(ch, MDC_OP_RD) == 0 || columns[ch] == vt_id_count(ch, MDC_OP_RD))
        vt_fail($sformatf("channel %0d issued no RD or no write, so the intervals were not run under reads and writes", ch));
      if (refreshes[ch] == 0) vt_fail($sformatf("channel %0d issued no REFAB", ch));
    end
    vt_id_on = 1'b0;
    vt_finish();
  endtask

  // ==========================================================================
  // Per-bank progress rows on both sides
  // ==========================================================================
  // Per-bank refresh at the shortest interval of the per-bank deadline rows.
  // The per-bank progress rows do not depend on the interval, and the row
  // for reads and writes limits the batch K = max(BATCH_MIN, BATCH_MAX).
  // SCHED0 is written with K at that limit, one above it, back at it, and
  // with BATCH_MAX at 0, which the last row of the condition excludes.
  // STATUS.PROG_UNMET must follow each write within 30 cycles and raise its
  // event on each rise, with STATUS.REF_UNMET at 0 throughout. Reads and
  // writes run at each setting, the device models check every deadline, and
  // the traffic must complete. Section 12.8 gives no bound in cycles for
  // per-bank mode, so none is checked.
  task automatic vt_id_pb_setting(int batch_max, bit [1:0] prog, string what);
    bit     [31:0] sched0 = vt_cfg.sched0;
    longint        written_at;
    sched0[SCHED_BATCH_MAX_LSB+:SCHED_CNT_W] = SCHED_CNT_W'(batch_max);
    vt_id_irq_rise = -1;
    vt_reg_wr(REG_SCHED0, sched0);
    written_at = vt_cycle;
    vt_cycles(VT_ID_PU_LATE);
    if (prog == 2'b11) vt_id_pu_rise(written_at, what);
    vt_id_expect_status(prog, 2'b00, what);
    vt_id_expect_irq(prog, what);
    for (longint stop_at = vt_cycle + 4000; vt_cycle < stop_at;) vt_id_cg_step();
    vt_wait_idle(200000, what);
  endtask

  task automatic vt_test_id_ref_prog_pb();
    mdc_timing_set s = vt_ts[0];
    int            interval;
    int            limit;
    int            batch_min = int'(vt_cfg.sched0[SCHED_BATCH_MIN_LSB+:SCHED_CNT_W]);
    s.tick = 1;
    interval = vt_dr_pb_need(s, 1'b0);
    s.refipb = interval;
    vt_ts[0] = s;
    limit = vt_id_pb_batch_limit(s);
    $display("NOTE %s: per-bank interval %0d cycles, largest batch of the row for reads and writes %0d, BATCH_MIN %0d",
             vt_name, interval, limit, batch_min);
    if (limit < batch_min || limit + 1 > 63) begin
      vt_fail($sformatf("the per-bank row gives a batch limit of %0d, which SCHED0 cannot straddle above BATCH_MIN %0d",
                        limit, batch_min));
      vt_finish();
    end
    vt_cfg.ctrl = vt_id_bit(CTRL_REF_PB);
    vt_cfg.ref0 = {16'd0, 8'd32, 4'd2, 4'd1};
    vt_cfg.sched0[SCHED_BATCH_MAX_LSB+:SCHED_CNT_W] = SCHED_CNT_W'(limit);
    vt_bring_up();
    vt_reg_wr(REG_IRQ_ENABLE, vt_id_bit(VT_ID_IRQ_PROG_UNMET_CH0) | vt_id_bit(VT_ID_IRQ_PROG_UNMET_CH0 + 1));
    vt_id_reset_monitor();
    vt_id_on = 1'b1;
    vt_cfg.ctrl = vt_id_bit(CTRL_REF_PB) | vt_id_bit(CTRL_REF_EN);
    vt_id_arm_refresh_check(1'b1, 1, 2);
    vt_reg_wr(REG_CTRL, vt_cfg.ctrl | vt_id_bit(CTRL_SKIP_INIT));
    vt_cycles(VT_ID_PU_LATE);
    vt_id_expect_status(2'b00, 2'b00, "REF_EN with the batch at the per-bank row");
    vt_id_expect_irq(2'b00, "REF_EN with the batch at the per-bank row");

    vt_id_pb_setting(limit, 2'b00, "batch at the per-bank row");
    vt_id_pb_setting(limit + 1, 2'b11, "batch one above the per-bank row");
    vt_id_pb_setting(limit, 2'b00, "batch back at the per-bank row");
    vt_id_pb_setting(0, 2'b11, "BATCH_MAX 0");
    vt_id_pb_setting(limit, 2'b00, "batch at the per-bank row again");
    vt_id_on = 1'b0;
    vt_finish();
  endtask

  // ==========================================================================
  // Per-bank age deadline behind a refresh at its deadline
  // ==========================================================================
  // Per-bank refresh at the shortest interval the per-bank rows of section
  // 12.8 accept, with POSTPONE 1 and open pages. Idle stretches pull
  // refreshes in, and reads to every pair, heaviest on pair 0, keep every
  // pair busy in between, so that the round order shifts and pairs come close
  // to their age limit of section 12.6. The device models check every
  // deadline.
  //
  // The case of section 12.8 is a pair with at most two intervals left to
  // its limit while the refresh of another pair is at its deadline through
  // the debt. That refresh keeps its pair until its REFPB (section 12.3), so
  // the aged pair waits behind it and both REFPB commands must fit in those
  // two intervals. The test requires this case at least once. A pair inside
  // its last two intervals is counted once, by how it was served:
  //
  //   early   forced by age under traffic with the debt at POSTPONE-1, so
  //           before the due that would force a refresh through the debt
  //   taken   by a refresh at its deadline through the debt, with no other
  //           pair's refresh at its deadline ahead of it
  //   after   behind the REFPB of another pair at its deadline through the
  //           debt, and refreshed later (the case)
  localparam int VT_ID_PB_PHASES = 24;
  localparam int VT_ID_PB_NOTES = 6;

  typedef enum int {
    VT_ID_PB_EARLY,
    VT_ID_PB_TAKEN,
    VT_ID_PB_AFTER
  } vt_id_pb_way_e;

  bit     vt_id_pb_on;
  int     vt_id_pb_interval;
  int     vt_id_pb_limit;
  longint vt_id_pb_last     [2][8];
  bit     vt_id_pb_behind   [2][8];
  longint vt_id_pb_since    [2];
  int     vt_id_pb_refpb    [2];
  int     vt_id_pb_deadline [2];
  int     vt_id_pb_served   [2][3];
  longint vt_id_pb_margin   [2];
  longint vt_id_pb_oldest   [2];

  // A channel counts as under traffic once reads for it have been
  // outstanding for VT_ID_PB_SETTLE cycles, well past the last slot in which
  // a pull-in on idle time can still go out (section 12.2)
  localparam int VT_ID_PB_SETTLE = 64;

  function automatic bit vt_id_pb_busy(int ch);
    return !get_agent(2 * ch).idle() || !get_agent(2 * ch + 1).idle();
  endfunction

  function automatic longint vt_id_pb_left(int ch, int pair);
    return vt_id_pb_last[ch][pair] + longint'(vt_id_pb_limit) - vt_cycle;
  endfunction

  function automatic void vt_id_pb_count(int ch, int pair, vt_id_pb_way_e way, int debt);
    string ways[3] = '{"early, before the due that forces through the debt", "taken by the refresh at its deadline",
                       "after the REFPB of another pair at its deadline"};
    longint left = vt_id_pb_left(ch, pair);
    if (vt_id_pb_served[ch][way] < VT_ID_PB_NOTES)
      $display("NOTE %s channel %0d: pair %0d refreshed %0s at cycle %0d, debt %0d, %0d cycles before its limit", vt_name,
               ch, pair, ways[way], vt_cycle, debt, left);
    vt_id_pb_served[ch][way]++;
    if (left < vt_id_pb_margin[ch]) vt_id_pb_margin[ch] = left;
  endfunction

  always @(negedge clk) begin
    if (vt_id_pb_on && rst_n)
      for (int ch = 0; ch < 2; ch++) begin
        if (!vt_id_pb_busy(ch)) vt_id_pb_since[ch] = vt_cycle;
        if (phy_cmd_valid[ch] && phy_cmd_op[5*ch+:5] == MDC_OP_REFPB) begin
          automatic int     pair = int'(phy_cmd_bank[4*ch+:3]);
          automatic int     debt = vt_mt_debt(ch);
          automatic int     postpone = int'(vt_cfg.ref0[3:0]);
          automatic bit     settled = vt_cycle - vt_id_pb_since[ch] > longint'(VT_ID_PB_SETTLE);
          automatic bit     tight = vt_id_pb_left(ch, pair) <= 2 * vt_id_pb_interval;
          automatic longint age = vt_cycle - vt_id_pb_last[ch][pair];
          if (vt_trace)
            $display("TRACE channel %0d cycle %0d REFPB pair %0d debt %0d settled %0b left %0d", ch, vt_cycle, pair, debt,
                     settled, vt_id_pb_left(ch, pair));
          if (age > vt_id_pb_oldest[ch]) vt_id_pb_oldest[ch] = age;
          vt_id_pb_refpb[ch]++;

          if (vt_id_pb_behind[ch][pair]) vt_id_pb_count(ch, pair, VT_ID_PB_AFTER, debt);
          else if (tight && debt >= postpone) vt_id_pb_count(ch, pair, VT_ID_PB_TAKEN, debt);
          else if (tight && settled && debt == postpone - 1) vt_id_pb_count(ch, pair, VT_ID_PB_EARLY, debt);

          // Pairs left inside their last two intervals by a refresh at its
          // deadline through the debt
          if (debt >= postpone) begin
            vt_id_pb_deadline[ch]++;
            for (int other = 0; other < 8; other++)
              if (other != pair && vt_id_pb_left(ch, other) <= 2 * vt_id_pb_interval) vt_id_pb_behind[ch][other] = 1'b1;
          end
          vt_id_pb_behind[ch][pair] = 1'b0;
          vt_id_pb_last[ch][pair]   = vt_cycle;
        end
      end
  end

  // Reads of one chunk, at most depth outstanding on each port. Ports 0 and
  // 2 read pair 0 only, ports 1 and 3 every pair.
  function automatic void vt_id_pb_top_up(int depth);
    for (int p = 0; p < MDC_NUM_PORTS; p++) begin
      int ch = p / 2;
      while (get_agent(p).outstanding() < depth) begin
        bit [3:0] bank = (p % 2 == 0) ? 4'(8 * $urandom_range(1)) : 4'($urandom_range(15));
        void'(vt_rv_read(p, ch, bank, 16'($urandom_range(40)), 6'($urandom_range(63)), int'($urandom_range(15))));
      end
    end
  endfunction

  task automatic vt_test_id_refpb_age_wait();
    mdc_timing_set s = vt_ts[0];
    int            interval;
    int            limit;
    int            reached = 0;
    int            behind = 0;
    bit     [31:0] status;
    vt_cfg.ctrl = vt_id_bit(CTRL_REF_PB);
    vt_cfg.ref0 = {16'd0, 8'd32, 4'd2, 4'd1};
    s.tick = 1;
    interval = vt_dr_pb_need(s, 1'b0);
    s.refipb = interval;
    vt_ts[0] = s;
    limit = 8 * interval * (int'(vt_cfg.ref0[3:0]) + 1);
    vt_id_pb_interval = interval;
    vt_id_pb_limit    = limit;
    vt_bring_up();
    vt_id_reset_monitor();
    vt_id_on = 1'b1;
    for (int ch = 0; ch < 2; ch++) begin
      vt_id_pb_last[ch]     = '{default: vt_cycle};
      vt_id_pb_behind[ch]   = '{default: 1'b0};
      vt_id_pb_served[ch]   = '{default: 0};
      vt_id_pb_deadline[ch] = 0;
      vt_id_pb_refpb[ch]    = 0;
      vt_id_pb_oldest[ch]   = 0;
      vt_id_pb_margin[ch]   = longint'(limit);
      vt_id_pb_since[ch]    = vt_cycle;
    end
    vt_cfg.ctrl = vt_id_bit(CTRL_REF_PB) | vt_id_bit(CTRL_REF_EN);
    vt_id_arm_refresh_check(1'b1, int'(vt_cfg.ref0[3:0]), int'(vt_cfg.ref0[7:4]));
    vt_mt_start('0, {16'd4096, 16'd64}, VT_MT_PWR1_FREE, VT_MT_CAL_RESET, VT_MT_CAL_RESET, VT_MT_REF1_RESET);
    vt_id_pb_on = 1'b1;
    $display("NOTE %s: per-bank interval %0d cycles (tpbR2pbR %0d, tRPpb %0d, tRFCpb %0d), bank limit %0d cycles",
             vt_name, interval, s.tpbr2pbr, s.trppb, s.trfcpb, limit);
    vt_cycles(VT_ID_PU_LATE);
    vt_reg_rd(REG_STATUS, status);
    $display("RESULT %s: STATUS.REF_UNMET %b at the per-bank row", vt_name, vt_id_field(status, STATUS_REF_UNMET_LSB));
    if (vt_id_field(status, STATUS_REF_UNMET_LSB) != 2'b00)
      vt_fail($sformatf("STATUS.REF_UNMET %b at the per-bank row (section 12.8)", vt_id_field(status, STATUS_REF_UNMET_LSB)));

    for (int phase = 0; phase < VT_ID_PB_PHASES; phase++) begin
      longint stop_at;
      vt_cycles(int'($urandom_range(6 * interval, 2 * interval)));
      stop_at = vt_cycle + longint'($urandom_range(24 * interval, 8 * interval));
      while (vt_cycle < stop_at) begin
        vt_id_pb_top_up(12);
        vt_cycles(4);
      end
      vt_wait_idle(100000, "reads of the phase");
    end

    // A pair left behind has at most two intervals to go
    vt_cycles(2 * interval + 8);
    vt_id_pb_on = 1'b0;
    for (int ch = 0; ch < 2; ch++) begin
      reached += vt_id_pb_served[ch][VT_ID_PB_AFTER];
      for (int pair = 0; pair < 8; pair++) if (vt_id_pb_behind[ch][pair]) behind++;
      $display("RESULT %s channel %0d: %0d REFPB, %0d at the deadline through the debt, pairs within two intervals of their limit served %0d early, %0d taken, %0d after, least margin %0d cycles, longest pair age %0d cycles against %0d",
               vt_name, ch, vt_id_pb_refpb[ch], vt_id_pb_deadline[ch], vt_id_pb_served[ch][VT_ID_PB_EARLY],
               vt_id_pb_served[ch][VT_ID_PB_TAKEN], vt_id_pb_served[ch][VT_ID_PB_AFTER], vt_id_pb_margin[ch],
               vt_id_pb_oldest[ch], limit);
    end
    if (behind != 0)
      vt_fail($sformatf("%0d pairs left behind a refresh at its deadline were never refreshed afterwards", behind));
    if (reached == 0)
      vt_fail("no pair within two intervals of its limit waited behind another pair's refresh at its deadline through the debt, so the case was not reached");
    vt_id_on = 1'b0;
    vt_finish();
  endtask

  // ==========================================================================
  // Test list
  // ==========================================================================
  `VT_TEST("sr_idle_sp3",      400000, vt_test_id_sr_idle(3, 700, 1'b1))
  `VT_TEST("sr_idle_sp0",      600000, vt_test_id_sr_idle(0, 8000, 1'b0))
  `VT_TEST("ref_prog_row",     600000, vt_test_id_ref_prog_row())
  `VT_TEST("ref_prog_unmet",   1500000, vt_test_id_ref_prog_unmet())
  `VT_TEST("ab_prog_closeout", 400000, vt_test_id_ab_prog_closeout())
  `VT_TEST("ref_prog_pb",      600000, vt_test_id_ref_prog_pb())
  `VT_TEST("refpb_age_wait",   600000, vt_test_id_refpb_age_wait())
