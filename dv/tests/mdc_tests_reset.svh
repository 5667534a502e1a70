// ============================================================================
// mdc_tests_reset.svh : reset and soak tests
// ============================================================================

  // ==========================================================================
  // Device states at a reset and phases of a switch
  // ==========================================================================
  localparam int VT_RS_BANKS_OPEN   = 0;
  localparam int VT_RS_POWER_DOWN   = 1;
  localparam int VT_RS_SELF_REFRESH = 2;
  localparam int VT_RS_SWITCH       = 3;
  localparam int VT_RS_REFRESH      = 4;

  localparam int VT_PH_MR16  = 0;
  localparam int VT_PH_TABLE = 1;
  localparam int VT_PH_PHY   = 2;
  localparam int VT_PH_CLKM  = 3;
  localparam int VT_PH_TFC   = 4;
  localparam int VT_PH_TRAIN = 5;
  localparam int VT_PH_COUNT = 6;

  bit [31:0]  vt_rst_pwr0;
  mdc_axi_txn vt_rst_first[$];

  function automatic string vt_phase_name(int phase);
    case (phase)
      VT_PH_MR16:  return "after the first MR16 write";
      VT_PH_TABLE: return "inside the mode-register table";
      VT_PH_PHY:   return "in the PHY frequency handshake";
      VT_PH_CLKM:  return "in the clock change, new period running";
      VT_PH_TFC:   return "inside tFC after the swap";
      default:     return "in the retraining after the swap";
    endcase
  endfunction

  // ==========================================================================
  // Model hooks
  // ==========================================================================
  function automatic int vt_recoveries(int ch);
    return (ch == 0) ? g_phy[0].u_phy.recoveries : g_phy[1].u_phy.recoveries;
  endfunction

  function automatic bit vt_init_handshake_left(int ch);
    return (ch == 0) ? g_phy[0].u_phy.init_expected : g_phy[1].u_phy.init_expected;
  endfunction

  function automatic void vt_phy_fsp_zero();
    g_phy[0].u_phy.fsp_at_last_switch = 0;
    g_phy[1].u_phy.fsp_at_last_switch = 0;
  endfunction

  function automatic int vt_open_banks(int ch);
    mdc_dev_model device = vt_dev(ch);
    int           n = 0;
    foreach (device.bank_open[b]) if (device.bank_open[b]) n++;
    return n;
  endfunction

  function automatic bit vt_in_state(int ch, mdc_dev_model::power_state_e state);
    return vt_dev(ch).power_state == state;
  endfunction

  // Refresh deadlines restart at the first cycle with REF_EN and INIT_DONE
  function automatic void vt_refresh_check(bit on, string reason);
    for (int ch = 0; ch < 2; ch++)
      if (on && vt_cfg.ctrl[CTRL_REF_EN])
        vt_dev(ch).start_refresh_check($time, vt_cfg.ctrl[CTRL_REF_PB], int'(vt_cfg.ref0[REF_POSTPONE_LSB+:4]),
                                       int'(vt_cfg.ref0[REF_PULLIN_LSB+:4]));
      else vt_dev(ch).stop_refresh_check(reason);
  endfunction

  // ==========================================================================
  // Register steps
  // ==========================================================================
  task automatic vt_switch(int target, int limit = 40000);
    bit [31:0] status;
    int        n;
    vt_sc_expect = 1'b1;
    vt_reg_wr(REG_FSP_SWITCH, 32'(target));
    for (n = 0; n < limit; n++) begin
      vt_reg_rd(REG_STATUS, status);
      if (!status[STATUS_SWITCH_BUSY]) break;
    end
    if (status[STATUS_SWITCH_BUSY]) begin
      vt_fail($sformatf("the switch to set point %0d did not finish (STATUS %08h)", target, status));
      $fatal(1, "%s: switch did not finish", vt_name);
    end
    if (int'(status[STATUS_ACTIVE_FSP_LSB+:2]) != target)
      vt_fail($sformatf("STATUS.ACTIVE_FSP %0d after a switch to %0d", status[STATUS_ACTIVE_FSP_LSB+:2], target));
    for (int ch = 0; ch < 2; ch++)
      if (int'(vt_dev(ch).active_sp) != target)
        vt_fail($sformatf("PHY %0d runs set point %0d after a switch to %0d", ch, vt_dev(ch).active_sp, target));
    vt_sc_check($sformatf("switch to set point %0d at cycle %0d", target, vt_sc_accept));
  endtask

  // Boot set point after an initialization: STATUS, clock, PHY latencies and
  // the boot table in device FSP 0 with MR16 at 0
  task automatic vt_check_boot_state(int boot, string what);
    bit [31:0] status;
    bit [31:0] irq_bits;
    vt_reg_rd(REG_STATUS, status);
    vt_reg_rd(REG_IRQ_STATUS, irq_bits);
    if (int'(status[STATUS_ACTIVE_FSP_LSB+:2]) != boot)
      vt_fail($sformatf("%s: STATUS.ACTIVE_FSP %0d, boot set point %0d", what, status[STATUS_ACTIVE_FSP_LSB+:2], boot));
    if (status[STATUS_INIT_BUSY]) vt_fail($sformatf("%s: STATUS.INIT_BUSY still set with INIT_DONE", what));
    if (!irq_bits[IRQ_INIT_DONE]) vt_fail($sformatf("%s: IRQ_STATUS.INIT_DONE not set", what));
    if (u_clkm.current_ps != u_clkm.period_ps[boot])
      vt_fail($sformatf("%s: clock period %0d ps, boot set point period %0d ps", what, u_clkm.current_ps,
                        u_clkm.period_ps[boot]));
    for (int ch = 0; ch < 2; ch++) begin
      mdc_dev_model device = vt_dev(ch);
      if (int'(device.active_sp) != boot)
        vt_fail($sformatf("%s: PHY %0d runs the latencies of set point %0d", what, ch, device.active_sp));
      if (device.mr16 != 8'h00) vt_fail($sformatf("%s: device %0d MR16 %02h, expected 00", what, ch, device.mr16));
      if (device.check_mr_table(vt_ts[boot], what) != 0)
        vt_fail($sformatf("%s: device %0d FSP 0 does not hold the boot table", what, ch));
    end
    vt_reg_wr(REG_IRQ_STATUS, irq_bits);
  endtask

  // Full initialization right after a reset. Only the boot set is loaded
  // first, so the first device command comes as early as software allows.
  task automatic vt_init_after_reset(int boot, string what);
    mdc_timing_set s = vt_ts[boot];
    int            recovered[2];
    for (int ch = 0; ch < 2; ch++) recovered[ch] = vt_recoveries(ch);
    s.pack();
    for (int w = 0; w < TSET_WORDS; w++)
      vt_reg_wr(REG_TSET_SHADOW + REG_TSET_STRIDE * 12'(boot) + 12'(4 * w), s.words[w]);
    vt_reg_wr(REG_COMMIT, 32'd1 << boot);
    vt_reg_wr(REG_CTRL, vt_cfg.ctrl | (32'(boot) << CTRL_BOOT_FSP_LSB) | (32'd1 << CTRL_INIT_START));
    vt_program_cfg();
    vt_reg_wr(REG_PWR0, vt_rst_pwr0);
    vt_wait_init(20000);
    vt_refresh_check(1'b1, "");
    for (int ch = 0; ch < 2; ch++) begin
      if (vt_recoveries(ch) == recovered[ch])
        vt_fail($sformatf("%s: no recovery handshake on channel %0d", what, ch));
      if (vt_init_handshake_left(ch))
        vt_fail($sformatf("%s: no frequency handshake after the recovery on channel %0d", what, ch));
    end
    vt_check_boot_state(boot, what);
    vt_phy_fsp_zero();
    vt_program_sets();
  endtask

  // ==========================================================================
  // Reset with an access on every port in the first cycle after it
  // ==========================================================================
  // The masters present AW, W and AR from the first rising edge with rst_n
  // high, so the handshake of the first cycle completes on the next edge.
  task automatic vt_reset_now(int hold, bit device_reset, output longint released, input bit at_once = 1'b0);
    bit [31:0] value;
    $display("NOTE reset asserted at cycle %0d for %0d cycles", vt_cycle + 1, hold);
    vt_set_reset(1'b1, at_once);
    vt_refresh_check(1'b0, "the block is in reset");
    @(posedge clk);

    // SKIP_INIT needs the device idle in FSP 0 with every bank closed, so
    // that variant closes the device banks as an external device reset
    // would, once the PHY has no data in flight.
    if (device_reset) begin
      vt_cycles(hold / 2);
      for (int ch = 0; ch < 2; ch++) vt_dev(ch).reset_state();
    end
    for (int p = 0; p < MDC_NUM_PORTS; p++) vt_knobs(p, 0, 100, 100);
    vt_rst_first.delete();
    for (int p = 0; p < MDC_NUM_PORTS; p++) begin
      bit [31:0] at = 32'h0810_0000 + 32'h1000 * p + 32'(64 * $urandom_range(15));
      vt_rst_first.push_back(get_agent(p).write(6'(1), at, 0));
      vt_rst_first.push_back(get_agent(p).read(6'(2), at + 32'h800, 0));
    end
    if (hold > 1) vt_cycles(device_reset ? hold - 1 - hold / 2 : hold - 1);
    vt_set_reset(1'b0);
    released = vt_cycle;

    // APB in the first cycle reads the reset values
    vt_reg_rd(REG_ID, value);
    if (value != MDC_ID_VALUE) vt_fail($sformatf("ID %08h in the first cycle after reset", value));
    vt_reg_rd(REG_STATUS, value);
    if (value != 32'h0) vt_fail($sformatf("STATUS %08h right after reset, expected 0", value));
    vt_reg_rd(REG_CTRL, value);
    if (value != 32'h0) vt_fail($sformatf("CTRL %08h right after reset, expected 0", value));

    foreach (vt_rst_first[i])
      if (!vt_rst_first[i].accepted || vt_rst_first[i].t_addr != released + 1)
        vt_fail($sformatf("%s not accepted in the first cycle after reset (released at %0d, accepted %0d at %0d)",
                          vt_rst_first[i].describe(), released, vt_rst_first[i].accepted, vt_rst_first[i].t_addr));
  endtask

  // ==========================================================================
  // Reaching a state
  // ==========================================================================
  // Conditions are sampled at the falling edge. The reset follows at the
  // next falling edge, after the command of the current cycle has reached
  // the device.
  task automatic vt_reach(int kind, int phase, int target, string what);
    int  mrw_seen = 0;
    bit  ack_seen = 1'b0;
    bit  found = 1'b0;
    int  n;
    for (n = 0; n < 200000 && !found; n++) begin
      @(negedge clk);
      case (kind)
        VT_RS_BANKS_OPEN:
        found = vt_open_banks(0) > 0 && vt_open_banks(1) > 0 && g_phy[0].u_phy.data_in_flight();
        VT_RS_POWER_DOWN:
        found = vt_in_state(0, mdc_dev_model::PS_POWER_DOWN) && vt_in_state(1, mdc_dev_model::PS_POWER_DOWN);
        VT_RS_SELF_REFRESH:
        found = vt_in_state(0, mdc_dev_model::PS_SELF_REFRESH) && vt_in_state(1, mdc_dev_model::PS_SELF_REFRESH);
        VT_RS_REFRESH:
        found = phy_cmd_valid[0] && (phy_cmd_op[4:0] == MDC_OP_REFAB || phy_cmd_op[4:0] == MDC_OP_REFPB);
        default: begin
          if (phy_cmd_valid[0] && phy_cmd_op[4:0] == MDC_OP_MRW) mrw_seen++;
          if (clkm_ack) ack_seen = 1'b1;
          case (phase)
            VT_PH_MR16:  found = mrw_seen == 1;
            VT_PH_TABLE: found = mrw_seen == 3;
            VT_PH_PHY:   found = phy_freq_req[0] && !phy_freq_ack[0];
            VT_PH_CLKM:  found = clkm_req && clkm_ack && u_clkm.current_ps == u_clkm.period_ps[target];
            VT_PH_TFC:   found = ack_seen && !clkm_ack;
            default:     found = phy_train_start[0];
          endcase
        end
      endcase
    end
    if (!found) begin
      vt_fail($sformatf("%s was not reached within %0d cycles", what, n));
      $fatal(1, "%s: state not reached", vt_name);
    end
    $display("NOTE %s reached at cycle %0d: device 0 %0d and device 1 %0d banks open, MR16 %02h, set point %0d", what,
             vt_cycle, vt_open_banks(0), vt_open_banks(1), vt_dev(0).mr16, vt_dev(0).active_sp);
  endtask

  // ==========================================================================
  // Reset in each device state, then an access in the first cycle after it
  // ==========================================================================
  function automatic void vt_reset_cfg(int kind, int round);
    vt_cfg.ctrl = 32'd1 << CTRL_REF_EN;
    vt_rst_pwr0 = 32'h1000_0040;
    case (kind)
      VT_RS_POWER_DOWN: begin
        vt_cfg.ctrl |= 32'd1 << CTRL_PD_EN;
        vt_rst_pwr0 = 32'h1000_0010;
      end
      VT_RS_SELF_REFRESH: begin
        vt_cfg.ctrl |= (32'd1 << CTRL_PD_EN) | (32'd1 << CTRL_SR_EN);
        vt_rst_pwr0 = 32'h0120_0010;
      end
      VT_RS_SWITCH: vt_cfg.ctrl |= 32'd1 << CTRL_TRAIN_EN;
      VT_RS_REFRESH: if (round % 2 == 1) vt_cfg.ctrl |= 32'd1 << CTRL_REF_PB;
      default: ;
    endcase
  endfunction

  task automatic vt_reset_traffic(int count);
    for (int p = 0; p < MDC_NUM_PORTS; p++) vt_knobs(p, 10, 80, 80);
    for (int i = 0; i < count; i++)
      for (int p = 0; p < MDC_NUM_PORTS; p++) void'(vt_random_txn(p, pct_hit(50), 32'h0800_0000, 8192, 31, 8));
  endtask

  function automatic int vt_other_set(int current);
    int s = int'($urandom_range(MDC_NUM_FSP - 2)) + 1;
    return (current + s) % MDC_NUM_FSP;
  endfunction

  task automatic vt_test_reset_state(int kind, bit from_fsp1);
    int     rounds = (kind == VT_RS_SWITCH) ? VT_PH_COUNT : 2;
    longint released;
    vt_reset_cfg(kind, 0);
    vt_bring_up();
    vt_reg_wr(REG_PWR0, vt_rst_pwr0);
    vt_refresh_check(1'b1, "");
    for (int round = 0; round < rounds; round++) begin
      string what;
      int    target = 0;
      vt_reset_traffic(20);
      vt_cycles(200 + int'($urandom_range(300)));
      case (kind)
        VT_RS_BANKS_OPEN: what = "banks open with data in flight";
        VT_RS_POWER_DOWN: begin
          vt_wait_idle(200000, "traffic before power-down");
          what = "power-down on both channels";
        end
        VT_RS_SELF_REFRESH: begin
          vt_wait_idle(200000, "traffic before self-refresh");
          what = "self-refresh on both channels";
        end
        VT_RS_REFRESH: what = vt_cfg.ctrl[CTRL_REF_PB] ? "REFPB on channel 0" : "REFAB on channel 0";
        default: begin
          int from = 0;
          if (from_fsp1) begin
            from = vt_other_set(0);
            vt_switch(from);
            vt_reset_traffic(10);
            vt_cycles(150);
          end
          target = vt_other_set(from);
          what   = $sformatf("switch from %0d to %0d at device FSP %0d, %s", from, target, vt_dev(0).fsp_op(), vt_phase_name(round));
          vt_reg_wr(REG_FSP_SWITCH, 32'(target));
        end
      endcase
      vt_reach(kind, round, target, what);
      vt_reset_cfg(kind, round + 1);
      vt_reset_now(1 + int'($urandom_range(11)), 1'b0, released);
      vt_init_after_reset(0, $sformatf("initialization after a reset %s", what));

      // Traffic and two switches from the state initialization left
      vt_reset_traffic(15);
      vt_switch(vt_other_set(0));
      vt_reset_traffic(15);
      vt_switch(0);
      vt_wait_idle(400000, "traffic after reset");
      foreach (vt_rst_first[i])
        if (!vt_rst_first[i].done) vt_fail($sformatf("%s of the first cycle never completed", vt_rst_first[i].describe()));
    end
    for (int p = 0; p < MDC_NUM_PORTS; p++) vt_knobs(p, 0, 100, 100);
    for (int p = 0; p < MDC_NUM_PORTS; p++) vt_read_back(p, 32'h0800_0000 + 2048 * p, 2048);
    for (int p = 0; p < MDC_NUM_PORTS; p++) vt_read_back(p, 32'h0810_0000 + 32'h1000 * p, 4096);
    vt_wait_idle(100000, "read back");
    vt_finish();
  endtask

  // ==========================================================================
  // Reset of the block alone at each step of a handshake
  // ==========================================================================
  // The clock manager and the PHYs keep their state through the reset. Their
  // acknowledges fall VT_HS_RELEASE cycles after the request, so one that is
  // high at the reset is still high when the block leaves it. The reset is
  // asserted at the falling edge at which the step is seen.
  localparam int VT_HS_SWITCH  = 0;
  localparam int VT_HS_UPDATE  = 1;
  localparam int VT_HS_TRAIN   = 2;
  localparam int VT_HS_RELEASE = 24;
  localparam int VT_HS_WINDOW  = 300;

  function automatic int vt_hs_steps(int kind);
    case (kind)
      VT_HS_SWITCH: return 7;
      VT_HS_UPDATE: return 3;
      default:      return 4;
    endcase
  endfunction

  function automatic string vt_hs_step_name(int kind, int step);
    string names_sw[] = '{"PHY frequency request up, acknowledge pending", "PHY frequency acknowledge up",
                          "PHY frequency request down, acknowledge still up", "clock request up, old period",
                          "clock request up, acknowledge at the next edge", "clock acknowledge up",
                          "clock request down, acknowledge still up"};
    string names_upd[] = '{"update request up, not acknowledged", "update window open",
                           "update request down, acknowledge still up"};
    string names_train[] = '{"retraining request up, window not open", "retraining window open",
                             "retraining done, start still up", "start down, done still up"};
    case (kind)
      VT_HS_SWITCH: return names_sw[step];
      VT_HS_UPDATE: return names_upd[step];
      default:      return names_train[step];
    endcase
  endfunction

  function automatic bit vt_hs_at(int kind, int step, int ch, int target);
    case (kind)
      VT_HS_SWITCH:
      case (step)
        0:       return phy_freq_req[0] && !phy_freq_ack[0];
        1:       return phy_freq_req[0] && phy_freq_ack[0];
        2:       return !phy_freq_req[0] && phy_freq_ack[0];
        3:       return clkm_req && !clkm_ack && u_clkm.busy && u_clkm.next_ps != u_clkm.period_ps[target];
        4:       return clkm_req && !clkm_ack && u_clkm.busy && u_clkm.count == 1;
        5:       return clkm_req && clkm_ack;
        default: return !clkm_req && clkm_ack;
      endcase
      VT_HS_UPDATE:
      case (step)
        0:       return phy_upd_req[ch] && !phy_upd_ack[ch];
        1:       return phy_upd_req[ch] && phy_upd_ack[ch];
        default: return !phy_upd_req[ch] && phy_upd_ack[ch];
      endcase
      default:
      case (step)
        0:       return phy_train_req[ch] && !phy_train_start[ch];
        1:       return phy_train_start[ch] && !phy_train_done[ch];
        2:       return phy_train_start[ch] && phy_train_done[ch];
        default: return !phy_train_start[ch] && phy_train_done[ch];
      endcase
    endcase
  endfunction

  // Slow handshakes, so that every step lasts long enough to be hit
  function automatic void vt_hs_models(bit slow);
    u_clkm.random_delays = 1'b0;
    u_clkm.switch_delay  = slow ? 20 : 4;
    u_clkm.lock_delay    = slow ? 20 : 6;
    u_clkm.release_delay = slow ? VT_HS_RELEASE : 0;
    g_phy[0].u_phy.freq_ack_delay = slow ? 30 : 6;
    g_phy[1].u_phy.freq_ack_delay = slow ? 30 : 6;
    g_phy[0].u_phy.release_delay  = slow ? VT_HS_RELEASE : 0;
    g_phy[1].u_phy.release_delay  = slow ? VT_HS_RELEASE : 0;
  endfunction

  function automatic void vt_hs_request(int kind, int ch);
    if (kind == VT_HS_UPDATE) begin
      if (ch == 0) g_phy[0].u_phy.request_update(VT_HS_WINDOW);
      else g_phy[1].u_phy.request_update(VT_HS_WINDOW);
    end else if (kind == VT_HS_TRAIN) begin
      if (ch == 0) g_phy[0].u_phy.request_training(VT_HS_WINDOW);
      else g_phy[1].u_phy.request_training(VT_HS_WINDOW);
    end
  endfunction

  // True once neither PHY has an update or retraining pending or running
  function automatic bit vt_hs_phy_quiet();
    return phy_upd_req == '0 && phy_upd_ack == '0 && phy_train_req == '0 && phy_train_start == '0 &&
           phy_train_done == '0 && !g_phy[0].u_phy.upd_pending && !g_phy[1].u_phy.upd_pending &&
           !g_phy[0].u_phy.train_pending && !g_phy[1].u_phy.train_pending;
  endfunction

  // Every check of the device, PHY and clock-manager models is on
  function automatic void vt_hs_checks_on(string what);
    string off = "";
    for (int ch = 0; ch < 2; ch++) begin
      mdc_dev_model d = vt_dev(ch);
      if (vt_cfg.ctrl[CTRL_REF_EN] && !d.ref_check_en) off = {off, $sformatf(" ch%0d refresh deadlines", ch)};
      if (!d.fatal_on_violation) off = {off, $sformatf(" ch%0d timing rules", ch)};
      if (!d.prea_tras_check) off = {off, $sformatf(" ch%0d PREA tRAS", ch)};
      if (d.violations != 0) off = {off, $sformatf(" ch%0d has %0d violations", ch, d.violations)};
    end
    if (!g_phy[0].u_phy.check_mr_at_switch || !g_phy[1].u_phy.check_mr_at_switch) off = {off, " mode registers at a switch"};
    if (!g_phy[0].u_phy.fatal_on_error || !g_phy[1].u_phy.fatal_on_error) off = {off, " PHY protocol"};
    if (!g_phy[0].u_phy.check_mask_on_wr || !g_phy[1].u_phy.check_mask_on_wr) off = {off, " WR mask"};
    if (!u_clkm.fatal_on_error) off = {off, " clock-manager protocol"};
    if (off != "") vt_fail($sformatf("%s: model checks off or failing:%s", what, off));
  endfunction

  task automatic vt_test_reset_handshake(int kind);
    int     steps = vt_hs_steps(kind);
    int     hits = 0;
    longint released;
    vt_cfg.ctrl = 32'd1 << CTRL_REF_EN;
    vt_rst_pwr0 = 32'h1000_0040;
    vt_bring_up();
    vt_reg_wr(REG_PWR0, vt_rst_pwr0);
    vt_refresh_check(1'b1, "");
    for (int round = 0; round < 2 * steps; round++) begin
      int    step = round % steps;
      int    ch = (round / steps) % 2;
      int    target = vt_other_set(0);
      string what;
      bit    found = 1'b0;
      int    n;
      vt_hs_models(1'b1);
      vt_reset_traffic(15);
      vt_cycles(100 + int'($urandom_range(200)));
      what = $sformatf("%s on channel %0d", vt_hs_step_name(kind, step), (kind == VT_HS_SWITCH) ? 0 : ch);
      if (kind == VT_HS_SWITCH) begin
        what = $sformatf("switch from 0 to %0d, %s", target, what);
        vt_reg_wr(REG_FSP_SWITCH, 32'(target));
      end else vt_hs_request(kind, ch);
      for (n = 0; n < 100000 && !found; n++) begin
        @(negedge clk);
        found = vt_hs_at(kind, step, ch, target);
      end
      if (!found) begin
        vt_fail($sformatf("%s was not reached within %0d cycles", what, n));
        $fatal(1, "%s: handshake step not reached", vt_name);
      end
      hits++;
      $display("NOTE %s at cycle %0d: freq req/ack %b/%b, clkm req/ack %0d/%0d, upd req/ack %b/%b, train req/start/done %b/%b/%b",
               what, vt_cycle, phy_freq_req, phy_freq_ack, clkm_req, clkm_ack, phy_upd_req, phy_upd_ack,
               phy_train_req, phy_train_start, phy_train_done);
      vt_reset_cfg(VT_RS_BANKS_OPEN, 0);
      vt_reset_now(1 + int'($urandom_range(11)), 1'b0, released, 1'b1);
      vt_init_after_reset(0, $sformatf("initialization after a reset with %s", what));
      vt_hs_checks_on($sformatf("after the reset with %s", what));

      // A request that the reset left open, or an update or retraining that
      // it cut short, is served after initialization.
      vt_hs_models(1'b0);
      for (n = 0; n < 50000 && !vt_hs_phy_quiet(); n++) @(posedge clk);
      if (!vt_hs_phy_quiet())
        vt_fail($sformatf("after the reset with %s: the PHY update or retraining request was not served", what));

      vt_reset_traffic(15);
      vt_switch(vt_other_set(0));
      vt_reset_traffic(10);
      vt_switch(0);
      vt_wait_idle(400000, "traffic after reset");
      foreach (vt_rst_first[i])
        if (!vt_rst_first[i].done) vt_fail($sformatf("%s of the first cycle never completed", vt_rst_first[i].describe()));
    end
    $display("RESULT %s: %0d handshake steps reset, PHY changes abandoned %0d and %0d, clock changes abandoned %0d, updates interrupted %0d and %0d, retrainings interrupted %0d and %0d",
             vt_name, hits, g_phy[0].u_phy.aborted_changes, g_phy[1].u_phy.aborted_changes, u_clkm.aborts,
             g_phy[0].u_phy.interrupted_updates, g_phy[1].u_phy.interrupted_updates,
             g_phy[0].u_phy.interrupted_trainings, g_phy[1].u_phy.interrupted_trainings);
    for (int p = 0; p < MDC_NUM_PORTS; p++) vt_knobs(p, 0, 100, 100);
    for (int p = 0; p < MDC_NUM_PORTS; p++) vt_read_back(p, 32'h0810_0000 + 32'h1000 * p, 4096);
    vt_wait_idle(100000, "read back");
    vt_finish();
  endtask

  // ==========================================================================
  // Reset with an acknowledge left high for a long time
  // ==========================================================================
  // The reset comes while the PHY or clock-manager acknowledge of a switch
  // is high, and the responders drop it VT_FA_RELEASE cycles after the reset
  // removed the request. Software loads all four sets and starts
  // initialization long before that, at set point VT_FA_BOOT.
  localparam int VT_FA_RELEASE = 1500;
  localparam int VT_FA_BOOT    = 3;

  bit           vt_fa_on;
  bit     [1:0] vt_fa_left_freq;
  bit     [1:0] vt_fa_left_init;
  bit           vt_fa_left_clkm;
  bit     [1:0] vt_fa_span;
  bit     [1:0] vt_fa_span_fsp   [2];
  bit           vt_fa_clkm_span;
  bit     [1:0] vt_fa_clkm_fsp;
  int           vt_fa_clkm_spans;
  int           vt_fa_clkm_cut;
  bit     [1:0] vt_fa_freq_q;
  bit     [1:0] vt_fa_init_q;
  bit           vt_fa_clkm_q;
  bit     [5:0] vt_fa_fsp_q;
  bit           vt_fa_rst_q;
  int           vt_fa_spans      [2];
  int           vt_fa_cut        [2];
  int           vt_fa_changes;
  int           vt_fa_early;
  int           vt_fa_moves;
  longint       vt_fa_first;
  longint       vt_fa_left_end;
  longint       vt_fa_init_write;
  longint       vt_fa_first_req;

  always @(posedge clk) begin
    if (vt_fa_on && !rst_n) begin
      // Reset ends every handshake
      for (int ch = 0; ch < 2; ch++) if (vt_fa_span[ch]) vt_fa_cut[ch]++;
      if (vt_fa_clkm_span) vt_fa_clkm_cut++;
      vt_fa_span       = '0;
      vt_fa_clkm_span  = 1'b0;
      vt_fa_freq_q     = '0;
      vt_fa_init_q     = '0;
      vt_fa_clkm_q     = 1'b0;
      vt_fa_left_freq  = phy_freq_ack;
      vt_fa_left_init  = phy_init_ack;
      vt_fa_left_clkm  = clkm_ack;
      vt_fa_first      = -1;
      vt_fa_left_end   = -1;
      vt_fa_init_write = -1;
      vt_fa_first_req  = -1;
      if (phy_freq_fsp != '0) vt_fail($sformatf("phy_freq_fsp %b in reset, reset value 0", phy_freq_fsp));
      if ({clkm_fsp, phy_freq_fsp} != vt_fa_fsp_q && (phy_freq_ack != '0 || clkm_ack)) vt_fa_moves++;
    end else if (vt_fa_on) begin
      bit left;
      bit rise;
      left = (vt_fa_left_freq | vt_fa_left_init) != '0 || vt_fa_left_clkm;
      rise = ((phy_freq_req & ~vt_fa_freq_q) != '0) || ((phy_init_req & ~vt_fa_init_q) != '0) ||
             (clkm_req && !vt_fa_clkm_q);
      if (!vt_fa_rst_q) vt_fa_first = vt_cycle;

      // No request while a reset-left acknowledge is high
      if (rise && vt_fa_first_req < 0) vt_fa_first_req = vt_cycle;
      if (rise && left) begin
        vt_fa_early++;
        vt_fail($sformatf("request raised at cycle %0d while an acknowledge left by the reset is high (freq %b, init %b, clkm %0d)",
                          vt_cycle, vt_fa_left_freq, vt_fa_left_init, vt_fa_left_clkm));
      end
      if (left && {clkm_fsp, phy_freq_fsp} != vt_fa_fsp_q) vt_fa_moves++;
      vt_fa_left_freq &= phy_freq_ack;
      vt_fa_left_init &= phy_init_ack;
      vt_fa_left_clkm &= clkm_ack;
      if (left && (vt_fa_left_freq | vt_fa_left_init) == '0 && !vt_fa_left_clkm) vt_fa_left_end = vt_cycle;
      if (vt_fa_init_write < 0 && apb_psel && apb_penable && apb_pready && apb_pwrite &&
          apb_paddr[11:2] == REG_CTRL[11:2] && apb_pwdata[CTRL_INIT_START])
        vt_fa_init_write = vt_cycle;

      // Targets held from the rise of the request to the fall of the
      // acknowledge
      for (int ch = 0; ch < 2; ch++) begin
        if (phy_freq_req[ch] && !vt_fa_freq_q[ch]) begin
          vt_fa_span[ch]     = 1'b1;
          vt_fa_span_fsp[ch] = phy_freq_fsp[2*ch+:2];
        end else if (vt_fa_span[ch] && !phy_freq_req[ch] && !phy_freq_ack[ch]) begin
          vt_fa_span[ch] = 1'b0;
          vt_fa_spans[ch]++;
        end else if (vt_fa_span[ch] && phy_freq_fsp[2*ch+:2] != vt_fa_span_fsp[ch]) begin
          vt_fa_changes++;
          vt_fail($sformatf("channel %0d: phy_freq_fsp %0d at cycle %0d inside a handshake to set point %0d", ch,
                            phy_freq_fsp[2*ch+:2], vt_cycle, vt_fa_span_fsp[ch]));
        end
      end
      if (clkm_req && !vt_fa_clkm_q) begin
        vt_fa_clkm_span = 1'b1;
        vt_fa_clkm_fsp  = clkm_fsp;
      end else if (vt_fa_clkm_span && !clkm_req && !clkm_ack) begin
        vt_fa_clkm_span = 1'b0;
        vt_fa_clkm_spans++;
      end else if (vt_fa_clkm_span && clkm_fsp != vt_fa_clkm_fsp) begin
        vt_fa_changes++;
        vt_fail($sformatf("clkm_fsp %0d at cycle %0d inside a handshake to set point %0d", clkm_fsp, vt_cycle,
                          vt_fa_clkm_fsp));
      end
      vt_fa_freq_q = phy_freq_req;
      vt_fa_init_q = phy_init_req;
      vt_fa_clkm_q = clkm_req;
    end
    vt_fa_fsp_q = {clkm_fsp, phy_freq_fsp};
    vt_fa_rst_q = rst_n;
  end

  function automatic int vt_fa_phy_changes(int ch);
    return (ch == 0) ? g_phy[0].u_phy.freq_changes : g_phy[1].u_phy.freq_changes;
  endfunction

  task automatic vt_test_reset_freq_ack();
    longint released;
    vt_cfg.ctrl = 32'd1 << CTRL_REF_EN;
    vt_rst_pwr0 = 32'h1000_0040;
    vt_bring_up();
    vt_reg_wr(REG_PWR0, vt_rst_pwr0);
    vt_refresh_check(1'b1, "");
    vt_reset_traffic(15);
    vt_switch(VT_FA_BOOT);

    for (int round = 0; round < 2; round++) begin
      int    target = (round == 0) ? 2 : vt_other_set(VT_FA_BOOT);
      int    changes[2];
      int    spans[2];
      int    clock_changes;
      int    clock_spans;
      int    moves;
      int    recovered[2];
      string what;
      bit    found = 1'b0;
      int    n;
      vt_reset_traffic(20);
      vt_cycles(200 + int'($urandom_range(300)));

      // Switch with the late responder armed, reset at its acknowledge
      vt_fa_on = 1'b1;
      if (round == 0) begin
        g_phy[0].u_phy.freq_release_late = VT_FA_RELEASE;
        g_phy[1].u_phy.freq_release_late = VT_FA_RELEASE;
        what = $sformatf("switch from %0d to %0d, PHY frequency acknowledge up", VT_FA_BOOT, target);
      end else begin
        u_clkm.release_delay = VT_FA_RELEASE;
        what = $sformatf("switch from %0d to %0d, clock acknowledge up", VT_FA_BOOT, target);
      end
      vt_reg_wr(REG_FSP_SWITCH, 32'(target));
      for (n = 0; n < 100000 && !found; n++) begin
        @(negedge clk);
        found = (round == 0) ? (phy_freq_req == '1 && phy_freq_ack != '0) : (clkm_req && clkm_ack);
      end
      if (!found) begin
        vt_fail($sformatf("%s was not reached within %0d cycles", what, n));
        $fatal(1, "%s: handshake step not reached", vt_name);
      end
      u_clkm.release_delay = 0;
      for (int ch = 0; ch < 2; ch++)
        if (round == 0 && phy_freq_fsp[2*ch+:2] != 2'(target))
          vt_fail($sformatf("%s: phy_freq_fsp %0d on channel %0d", what, phy_freq_fsp[2*ch+:2], ch));
      if (round == 1 && clkm_fsp != 2'(target)) vt_fail($sformatf("%s: clkm_fsp %0d", what, clkm_fsp));
      $display("NOTE %s at cycle %0d: freq req/ack %b/%b, phy_freq_fsp %b, clkm req/ack %0d/%0d, clkm_fsp %0d", what,
               vt_cycle, phy_freq_req, phy_freq_ack, phy_freq_fsp, clkm_req, clkm_ack, clkm_fsp);
      moves = vt_fa_moves;
      vt_reset_now(2, 1'b0, released, 1'b1);
      for (int ch = 0; ch < 2; ch++) begin
        changes[ch]   = vt_fa_phy_changes(ch);
        spans[ch]     = vt_fa_spans[ch];
        recovered[ch] = vt_recoveries(ch);
      end
      clock_changes = u_clkm.switches;
      clock_spans   = vt_fa_clkm_spans;

      // Every set, then initialization at VT_FA_BOOT
      vt_program_sets();
      vt_reg_wr(REG_CTRL, vt_cfg.ctrl | (32'(VT_FA_BOOT) << CTRL_BOOT_FSP_LSB) | (32'd1 << CTRL_INIT_START));
      vt_program_cfg();
      vt_reg_wr(REG_PWR0, vt_rst_pwr0);
      vt_wait_init(20000);
      vt_refresh_check(1'b1, "");
      for (int ch = 0; ch < 2; ch++) begin
        if (vt_recoveries(ch) == recovered[ch]) vt_fail($sformatf("%s: no recovery handshake on channel %0d", what, ch));
        if (vt_init_handshake_left(ch))
          vt_fail($sformatf("%s: no frequency handshake after the recovery on channel %0d", what, ch));
      end
      vt_check_boot_state(VT_FA_BOOT, $sformatf("initialization after a reset with %s", what));
      vt_phy_fsp_zero();

      // The case is reached only if INIT_START came before the acknowledge fell
      $display("RESULT %s: from r = %0d, INIT_START at r+%0d, acknowledges low at r+%0d, first request at r+%0d, targets moved %0d times under a reset-left acknowledge",
               what, vt_fa_first, vt_fa_init_write - vt_fa_first, vt_fa_left_end - vt_fa_first,
               vt_fa_first_req - vt_fa_first, vt_fa_moves - moves);
      if (vt_fa_init_write < 0 || vt_fa_left_end < 0 || vt_fa_init_write >= vt_fa_left_end)
        vt_fail($sformatf("%s: INIT_START was not written while the acknowledge was still high", what));
      if (vt_fa_first_req <= vt_fa_left_end)
        vt_fail($sformatf("%s: first request at cycle %0d, acknowledges low only at %0d", what, vt_fa_first_req,
                          vt_fa_left_end));

      // Traffic and two switches, each with its own handshake
      vt_reset_traffic(15);
      vt_switch(vt_other_set(VT_FA_BOOT));
      vt_reset_traffic(10);
      vt_switch(VT_FA_BOOT);
      vt_wait_idle(400000, "traffic after reset");
      foreach (vt_rst_first[i])
        if (!vt_rst_first[i].done) vt_fail($sformatf("%s of the first cycle never completed", vt_rst_first[i].describe()));
      for (int ch = 0; ch < 2; ch++) begin
        int checked = vt_fa_spans[ch] - spans[ch];
        int acked = vt_fa_phy_changes(ch) - changes[ch];
        $display("RESULT %s: channel %0d, %0d handshakes after the reset checked, %0d acknowledged by the PHY", what, ch,
                 checked, acked);
        if (checked != 3 || acked != 3)
          vt_fail($sformatf("%s: channel %0d checked %0d handshakes and the PHY acknowledged %0d, expected 3", what, ch,
                            checked, acked));
      end
      $display("RESULT %s: %0d clock-manager handshakes after the reset checked, %0d acknowledged", what,
               vt_fa_clkm_spans - clock_spans, u_clkm.switches - clock_changes);
      if (vt_fa_clkm_spans - clock_spans != 3 || u_clkm.switches - clock_changes != 3)
        vt_fail($sformatf("%s: %0d clock-manager handshakes checked and %0d acknowledged, expected 3", what,
                          vt_fa_clkm_spans - clock_spans, u_clkm.switches - clock_changes));
    end
    vt_fa_on = 1'b0;

    $display("RESULT %s: handshakes cut by a reset %0d and %0d on the PHYs and %0d on the clock manager, requests under a reset-left acknowledge %0d, target changes inside a handshake %0d",
             vt_name, vt_fa_cut[0], vt_fa_cut[1], vt_fa_clkm_cut, vt_fa_early, vt_fa_changes);
    for (int ch = 0; ch < 2; ch++)
      if (vt_fa_cut[ch] != 1) vt_fail($sformatf("channel %0d: %0d handshakes cut by a reset, expected 1", ch, vt_fa_cut[ch]));
    if (vt_fa_clkm_cut != 1) vt_fail($sformatf("%0d clock-manager handshakes cut by a reset, expected 1", vt_fa_clkm_cut));
    for (int p = 0; p < MDC_NUM_PORTS; p++) vt_knobs(p, 0, 100, 100);
    for (int p = 0; p < MDC_NUM_PORTS; p++) vt_read_back(p, 32'h0800_0000 + 2048 * p, 2048);
    for (int p = 0; p < MDC_NUM_PORTS; p++) vt_read_back(p, 32'h0810_0000 + 32'h1000 * p, 4096);
    vt_wait_idle(100000, "read back");
    vt_finish();
  endtask

  // ==========================================================================
  // Reset in mid-traffic, with and without device initialization
  // ==========================================================================
  task automatic vt_test_reset(bit skip_init);
    longint released;
    vt_cfg.ctrl = '0;
    vt_rst_pwr0 = 32'h1000_0040;
    vt_bring_up();
    for (int round = 0; round < 3; round++) begin
      vt_reset_traffic(30);
      vt_cycles(300 + 97 * round);
      $display("NOTE reset with traffic in flight, %0d and %0d banks open", vt_open_banks(0), vt_open_banks(1));
      if (!skip_init) begin
        vt_reset_now(8 + round, 1'b0, released);
        vt_init_after_reset(0, "initialization after a reset in mid-traffic");
      end else begin
        vt_reset_now(16, 1'b1, released);
        vt_program_sets();
        vt_program_cfg();
        vt_reg_wr(REG_CTRL, (32'd1 << CTRL_SKIP_INIT) | (32'd1 << CTRL_INIT_START));
        vt_wait_init(20000);
        vt_phy_fsp_zero();
      end
      vt_wait_idle(200000, "traffic after reset");
      foreach (vt_rst_first[i])
        if (!vt_rst_first[i].done) vt_fail($sformatf("%s of the first cycle never completed", vt_rst_first[i].describe()));
    end
    for (int p = 0; p < MDC_NUM_PORTS; p++) vt_read_back(p, 32'h0800_0000 + 2048 * p, 2048);
    vt_wait_idle(100000, "read back");
    vt_finish();
  endtask

  // ==========================================================================
  // Soak: every feature at once
  // ==========================================================================
  // Commands count only while a segment's refresh check runs, so that an
  // entry made before REF_EN is set does not stand for one under traffic.
  int vt_soak_ops      [2][32];
  bit vt_soak_counting;

  always @(posedge clk)
    for (int ch = 0; ch < 2; ch++)
      if (rst_n && vt_soak_counting && phy_cmd_valid[ch]) vt_soak_ops[ch][phy_cmd_op[5*ch+:5]]++;

  // Longest random update or retraining window of the PHY models, in cycles
  localparam int VT_SOAK_HOLD_MAX = 40;

  // Refresh-rate multipliers of the soak. Codes 5 to 7 give half the
  // programmed interval rather than the quarter of the reset value, which
  // keeps the per-bank interval of every set point inside the programming
  // condition of section 12.8 (a quarter gives 2 ticks against a tpbR2pbR
  // of 9 ticks in cycles).
  localparam bit [31:0] VT_SOAK_REF_RATE = 32'h2224_4888;

  // Largest mode-register table and timing increase of a rewritten set
  localparam int VT_SOAK_MR_MAX = 6;
  localparam int VT_SOAK_SLACK  = 2;

  function automatic void vt_soak_maint(bit on);
    g_phy[0].u_phy.random_hold_max = VT_SOAK_HOLD_MAX;
    g_phy[1].u_phy.random_hold_max = VT_SOAK_HOLD_MAX;
    g_phy[0].u_phy.random_maint_en = on;
    g_phy[1].u_phy.random_maint_en = on;
  endfunction

  function automatic longint vt_soak_max(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  // Shortest refresh interval of the mode in ps, over every set point at the
  // largest rate the soak can reach (its MR4 codes run from 0 to 7)
  function automatic longint vt_soak_interval_ps(bit per_bank);
    bit [31:0] rate = vt_dev(0).ref_rate;
    longint    shortest = 64'h7FFF_FFFF_FFFF_FFFF;
    int        scale = 15;
    for (int code = 0; code < 8; code++) begin
      int e = int'(rate[4*code+:4]);
      if (e == 0) e = 1;
      if (e < scale) scale = e;
    end
    for (int sp = 0; sp < MDC_NUM_FSP; sp++) begin
      mdc_timing_set s = vt_ts[sp];
      longint ticks = longint'(((per_bank ? s.refipb : s.refiab) * scale) / 4);
      longint tick = longint'((s.tick == 0) ? 1 : s.tick) * longint'(u_clkm.period_ps[sp]);
      if (ticks * tick < shortest) shortest = ticks * tick;
    end
    return shortest;
  endfunction

  // Longest update or retraining window in ps, at the slowest clock, with
  // the handshake cycles around the hold
  function automatic longint vt_soak_hold_ps();
    longint slowest = 0;
    for (int sp = 0; sp < MDC_NUM_FSP; sp++) slowest = vt_soak_max(slowest, longint'(u_clkm.period_ps[sp]));
    return longint'(VT_SOAK_HOLD_MAX + 4) * slowest;
  endfunction

  // Longest switch window in ps, from its PREA to the end of its retraining,
  // over every pair of set points: tRPab, the MRW list, the PHY and clock
  // manager handshakes under the old clock, tFC and the retraining under the
  // new one, and the controller overhead budget (section 13.3)
  function automatic longint vt_soak_switch_ps();
    longint worst = 0;
    for (int from = 0; from < MDC_NUM_FSP; from++)
      for (int to = 0; to < MDC_NUM_FSP; to++) begin
        mdc_timing_set a = vt_ts[from];
        mdc_timing_set b = vt_ts[to];
        longint        old_ps = longint'(u_clkm.period_ps[from]);
        longint        new_ps = longint'(u_clkm.period_ps[to]);
        longint        mrw = vt_soak_max(vt_soak_max(a.tmrw, a.tmrd), a.ca_mr) + VT_SOAK_SLACK;
        longint        entries = vt_soak_max(a.mr_count, VT_SOAK_MR_MAX) + 2;
        longint        old_cycles = longint'(a.trpab + VT_SOAK_SLACK) + entries * mrw +
                                    longint'(g_phy[0].u_phy.freq_ack_delay + u_clkm.switch_delay + u_clkm.lock_delay + 8);
        longint        new_cycles = vt_soak_max(b.tfc, 6) + longint'(VT_SOAK_HOLD_MAX + 4);
        longint        total = old_cycles * old_ps + new_cycles * new_ps + 64 * vt_soak_max(old_ps, new_ps);
        worst = vt_soak_max(worst, total);
      end
    return worst;
  endfunction

  // A window of length w can see w/I+1 dues. MAINT_WIN is programmed for the
  // longest window of each kind at the shortest interval, and PULLIN, then
  // POSTPONE, is raised until the headroom can cover it (section 12.4). The
  // engine asks one refresh more for an update or a retraining.
  function automatic void vt_soak_windows(bit per_bank, output bit [31:0] ref0, output bit [31:0] maint_win);
    longint interval = vt_soak_interval_ps(per_bank);
    int     switch_win = int'(vt_soak_switch_ps() / interval) + 1;
    int     hold_win = int'(vt_soak_hold_ps() / interval) + 1;
    int     need = (switch_win > hold_win + 1) ? switch_win : hold_win + 1;
    int     postpone = 8;
    int     pullin = 8;
    if (need > postpone + pullin) pullin = need - postpone;
    if (pullin > 15) begin
      postpone = need - 15;
      pullin   = 15;
    end
    if (postpone > 15) $fatal(1, "soak: windows of %0d refreshes exceed what REF0 can cover", need);
    ref0      = (32'd32 << REF_IDLE_LSB) | (32'(pullin) << REF_PULLIN_LSB) | (32'(postpone) << REF_POSTPONE_LSB);
    maint_win = {8'd0, 8'(hold_win), 8'(hold_win), 8'(switch_win)};
    $display("NOTE soak: shortest interval %0d ps, switch window up to %0d ps, update and retraining up to %0d ps",
             interval, vt_soak_switch_ps(), vt_soak_hold_ps());
    $display("NOTE soak: MAINT_WIN %08h, REF0 %08h", maint_win, ref0);
  endfunction

  function automatic int vt_soak_handshakes(string kind);
    if (kind == "update") return g_phy[0].u_phy.updates + g_phy[1].u_phy.updates;
    if (kind == "train") return g_phy[0].u_phy.trainings + g_phy[1].u_phy.trainings;
    return g_phy[0].u_phy.freq_changes + g_phy[1].u_phy.freq_changes;
  endfunction

  // Intervals lengthened until the set is inside the deadline rows of
  // section 12.8 at the soak's largest rate, in either refresh mode and with
  // either setting of CTRL.REFPB_FAW
  function automatic void vt_soak_fit(mdc_timing_set s);
    longint scale = 15;
    longint tick = longint'((s.tick == 0) ? 1 : s.tick);
    longint need;
    for (int code = 0; code < 8; code++) begin
      longint e = longint'(VT_SOAK_REF_RATE[4*code+:4]);
      if (e == 0) e = 1;
      if (e < scale) scale = e;
    end
    need = longint'(vt_dr_pb_need(s, 1'b1));
    while ((longint'(s.refipb) * scale / 4) * tick < need) s.refipb++;
    need = longint'(vt_dr_ab_need(s));
    while ((longint'(s.refiab) * scale / 4) * tick < need) s.refiab++;
  endfunction

  // A set for the clock of set point sp with longer timings and another
  // mode-register table. Every value stays legal for that clock.
  function automatic mdc_timing_set vt_soak_variant(int sp);
    mdc_timing_set s = mdc_timing_set::lpddr5_like(u_clkm.period_ps[sp], sp);
    bit [7:0]      addrs[] = '{8'd1, 8'd2, 8'd3, 8'd10, 8'd11, 8'd12, 8'd13, 8'd17, 8'd18, 8'd22};
    s.trcd  += $urandom_range(2);
    s.tras  += $urandom_range(3);
    s.trppb += $urandom_range(2);
    s.trpab += $urandom_range(2);
    s.trrd  += $urandom_range(2);
    s.tfaw  += $urandom_range(4);
    s.trtp  += $urandom_range(2);
    s.twtp  += $urandom_range(2);
    s.tmrw  += $urandom_range(2);
    s.tmrd  += $urandom_range(2);
    s.trc     = s.tras + s.trppb;
    s.trdaact = s.trtp + s.trppb;
    s.twraact = s.twtp + s.trppb;
    vt_soak_fit(s);
    // Distinct addresses, so that every entry can be checked in the device
    for (int i = addrs.size() - 1; i > 0; i--) begin
      int       j = int'($urandom_range(i));
      bit [7:0] a = addrs[i];
      addrs[i] = addrs[j];
      addrs[j] = a;
    end
    s.mr_count = 1 + $urandom_range(5);
    for (int i = 0; i < TSET_MR_ENTRIES; i++) begin
      s.mr_addr[i] = addrs[i%addrs.size()];
      s.mr_op[i]   = 8'($urandom);
    end
    return s;
  endfunction

  task automatic vt_soak_write_shadow(int sp, mdc_timing_set s);
    s.pack();
    for (int w = 0; w < TSET_WORDS; w++)
      vt_reg_wr(REG_TSET_SHADOW + REG_TSET_STRIDE * 12'(sp) + 12'(4 * w), s.words[w]);
  endtask

  // Rewrite the shadow of a set other than the active one. A committed
  // rewrite reaches the device models at once, because no switch runs. An
  // uncommitted one has timings for a clock twice as slow and another
  // table, so a switch that took the shadow would break a device rule.
  task automatic vt_soak_rewrite(int active, bit commit);
    int            sp = vt_other_set(active);
    mdc_timing_set s;
    if (commit) begin
      s = vt_soak_variant(sp);
      vt_soak_write_shadow(sp, s);
      vt_reg_wr(REG_COMMIT, 32'd1 << sp);
      vt_ts[sp] = s.copy();
      for (int ch = 0; ch < 2; ch++) vt_dev(ch).set_tset(sp, s);
    end else begin
      s = mdc_timing_set::lpddr5_like(u_clkm.period_ps[sp] * 2, sp);
      for (int i = 0; i < TSET_MR_ENTRIES; i++) s.mr_op[i] = ~s.mr_op[i];
      vt_soak_write_shadow(sp, s);
    end
    $display("NOTE soak: shadow of set %0d rewritten%s at cycle %0d", sp, commit ? " and committed" : "", vt_cycle);
  endtask

  // Configuration of one segment, each segment in one refresh mode
  task automatic vt_soak_segment_start(bit per_bank);
    bit [31:0] pwr1;
    bit [31:0] maint_win;
    vt_cfg.ctrl = (32'd1 << CTRL_REF_EN) | (32'(per_bank) << CTRL_REF_PB) | (32'd1 << CTRL_PD_EN) |
                  (32'd1 << CTRL_SR_EN) | (32'd1 << CTRL_ZQ_EN) | (32'd1 << CTRL_TRAIN_EN) |
                  (32'($urandom_range(1)) << CTRL_REFPB_FAW);
    // The devices restart as after an external device reset, while the
    // block is held in reset.
    vt_soak_counting = 1'b0;
    vt_refresh_check(1'b0, "the block and the devices are reset between soak segments");
    vt_set_reset(1'b1);
    vt_cycles(4);
    for (int ch = 0; ch < 2; ch++) begin
      vt_dev(ch).reset_state();
      vt_dev(ch).mr16     = 8'h00;
      vt_dev(ch).mr4_en   = 1'b1;
      vt_dev(ch).mr4_read = 1'b0;
      vt_dev(ch).ref_rate = VT_SOAK_REF_RATE;
    end
    vt_soak_windows(per_bank, vt_cfg.ref0, maint_win);
    // REF_EN is set only by the write that starts the device model's check,
    // so that both count dues from the same cycle (section 12.6).
    vt_cfg.ctrl[CTRL_REF_EN] = 1'b0;
    vt_bring_up();
    vt_cfg.ctrl[CTRL_REF_EN] = 1'b1;
    vt_reg_wr(REG_MAINT_WIN, maint_win);
    vt_reg_wr(REG_REF_RATE, VT_SOAK_REF_RATE);
    pwr1 = {8'd2, 8'd12, 8'd64, 8'hFF};
    vt_reg_wr(REG_PWR0, {16'd400, 16'd24});
    vt_reg_wr(REG_PWR1, pwr1);
    vt_reg_wr(REG_REF1, (32'd1 << REF_MR4_EN) | (32'd6 << REF_TEMP_CODE_LSB) | 32'd60);
    vt_reg_wr(REG_CAL0, (32'd40 << CAL_LIMIT_LSB) | 32'd60);
    vt_reg_wr(REG_CAL1, (32'd60 << CAL_LIMIT_LSB) | 32'd150);
    vt_reg_wr(REG_CTRL, vt_cfg.ctrl | (32'd1 << CTRL_SKIP_INIT));
    vt_refresh_check(1'b1, "");
    vt_soak_counting = 1'b1;
    // Any interrupt of the condition is cleared once STATUS has followed the
    // writes (within 30 cycles).
    vt_cycles(32);
    vt_reg_wr(REG_IRQ_STATUS, (32'd1 << IRQ_REF_UNMET_CH0) | (32'd1 << IRQ_REF_UNMET_CH1));
    vt_phy_fsp_zero();
    vt_soak_maint(1'b1);
    $display("NOTE soak: segment with %s refresh, REFPB_FAW %0d, from cycle %0d", per_bank ? "per-bank" : "all-bank",
             vt_cfg.ctrl[CTRL_REFPB_FAW], vt_cycle);
  endtask

  // Stop the random maintenance requests and let every handshake end
  task automatic vt_soak_quiesce();
    vt_soak_maint(1'b0);
    vt_wait_idle(400000, "soak traffic");
    for (int n = 0; n < 20000; n++) begin
      if (phy_upd_req == '0 && phy_upd_ack == '0 && phy_train_req == '0 && phy_train_start == '0 &&
          phy_train_done == '0 &&
          !g_phy[0].u_phy.upd_pending && !g_phy[1].u_phy.upd_pending && !g_phy[0].u_phy.train_pending &&
          !g_phy[1].u_phy.train_pending)
        break;
      @(posedge clk);
    end
    vt_cycles(200);
  endtask

  // With halves at 3 the run has an all-bank and a per-bank segment of
  // budget/2 cycles each. At 1 or 2 it runs only that one of them, for the
  // whole budget, so that a long run fits the time limit of the runner.
  // The soak programs inside the condition of section 12.8, so neither
  // channel may report it unmet.
  task automatic vt_soak_check_condition();
    bit [31:0] status;
    bit [31:0] irq_bits;
    vt_reg_rd(REG_STATUS, status);
    vt_reg_rd(REG_IRQ_STATUS, irq_bits);
    $display("RESULT soak: STATUS.REF_UNMET %b, IRQ_STATUS.REF_UNMET %b%b at cycle %0d", status[STATUS_REF_UNMET_LSB+:2],
             irq_bits[IRQ_REF_UNMET_CH1], irq_bits[IRQ_REF_UNMET_CH0], vt_cycle);
    if (status[STATUS_REF_UNMET_LSB+:2] != 2'b00 || irq_bits[IRQ_REF_UNMET_CH0] || irq_bits[IRQ_REF_UNMET_CH1])
      vt_fail("refresh programming reported outside the condition of section 12.8");
  endtask

  task automatic vt_test_soak(longint budget, bit [1:0] halves = 2'b11);
    longint plus;
    int     active = 0;
    int     switches = 0;
    int     rewrites = 0;
    int     quiet_spells = 0;
    if ($value$plusargs("soak_cycles=%d", plus)) budget = plus;
    for (int sp = 0; sp < MDC_NUM_FSP; sp++) vt_soak_fit(vt_ts[sp]);
    $display("NOTE soak: %0d cycles in %0d segment%s", budget, $countones(halves), (halves == 2'b11) ? "s" : "");
    for (int segment = 0; segment < 2; segment++) begin
      longint stop;
      bit     per_bank = (segment == 1);
      if (!halves[segment]) continue;
      vt_soak_segment_start(per_bank);
      active = 0;
      stop   = vt_cycle + budget / $countones(halves);
      while (vt_cycle < stop) begin
        int action = int'($urandom_range(99));

        // Traffic, kept at a random depth on every port
        for (int p = 0; p < MDC_NUM_PORTS; p++)
          vt_knobs(p, int'($urandom_range(30)), 40 + int'($urandom_range(60)), 40 + int'($urandom_range(60)));
        for (int k = 0; k < 10; k++)
          for (int p = 0; p < MDC_NUM_PORTS; p++)
            if (get_agent(p).outstanding() < 6)
              void'(vt_random_txn(p, pct_hit(45), 32'h0D00_0000, 32768, 31, 8));

        // Display urgency and device temperature
        if (pct_hit(30)) axi2_urgency = 2'($urandom_range(3));
        if (pct_hit(10))
          for (int ch = 0; ch < 2; ch++) vt_dev(ch).set_temperature(3'($urandom_range(pct_hit(70) ? 3 : 7)));

        // One control action
        if (action < 20) begin
          int target = int'($urandom_range(MDC_NUM_FSP - 1));
          $display("NOTE soak: switch from %0d to %0d at cycle %0d", active, target, vt_cycle);
          vt_switch(target);
          active = target;
          switches++;
        end else if (action < 35) begin
          vt_soak_rewrite(active, pct_hit(50));
          rewrites++;
        end else if (action < 50) begin
          vt_wait_idle(400000, "soak traffic before a quiet spell");
          vt_cycles(300 + int'($urandom_range(2200)));
          quiet_spells++;
        end else vt_cycles(200 + int'($urandom_range(800)));
      end
      vt_soak_quiesce();
      vt_soak_check_condition();
      if (segment == 0 && halves[1]) vt_switch(0);
    end
    for (int p = 0; p < MDC_NUM_PORTS; p++) vt_knobs(p, 0, 100, 100);
    for (int p = 0; p < MDC_NUM_PORTS; p++) vt_read_back(p, 32'h0D00_0000 + 8192 * p, 8192);
    vt_wait_idle(200000, "read back");

    // Every feature must have run
    $display("RESULT soak: %0d switches, %0d shadow rewrites, %0d quiet spells, %0d PHY updates, %0d retrainings",
             switches, rewrites, quiet_spells, vt_soak_handshakes("update"), vt_soak_handshakes("train"));
    for (int ch = 0; ch < 2; ch++) begin
      string missing = "";
      int    ops[] = '{int'(MDC_OP_REFAB), int'(MDC_OP_REFPB), int'(MDC_OP_PDE), int'(MDC_OP_SRE), int'(MDC_OP_ZQS),
                       int'(MDC_OP_MRR), int'(MDC_OP_MRW), int'(MDC_OP_MWR)};
      $display("RESULT soak channel %0d: %0d REFAB, %0d REFPB, %0d PDE, %0d SRE, %0d ZQS, %0d MRR, %0d MRW, %0d MWR", ch,
               vt_soak_ops[ch][MDC_OP_REFAB], vt_soak_ops[ch][MDC_OP_REFPB], vt_soak_ops[ch][MDC_OP_PDE],
               vt_soak_ops[ch][MDC_OP_SRE], vt_soak_ops[ch][MDC_OP_ZQS], vt_soak_ops[ch][MDC_OP_MRR],
               vt_soak_ops[ch][MDC_OP_MRW], vt_soak_ops[ch][MDC_OP_MWR]);
      foreach (ops[i])
        if (vt_soak_ops[ch][ops[i]] == 0 && !(ops[i] == int'(MDC_OP_REFAB) && !halves[0]) &&
            !(ops[i] == int'(MDC_OP_REFPB) && !halves[1]))
          missing = {missing, " ", mdc_dev_model::op_name(5'(ops[i]))};
      if (missing != "") vt_fail($sformatf("channel %0d never issued:%s", ch, missing));
    end
    if (switches < 4) vt_fail($sformatf("only %0d switches ran", switches));
    if (vt_soak_handshakes("update") == 0) vt_fail("no PHY update ran");
    if (vt_soak_handshakes("train") == 0) vt_fail("no retraining ran");
    vt_finish();
  endtask

  // ==========================================================================
  // Test list
  // ==========================================================================
  `VT_TEST("reset_traffic",         600000, vt_test_reset(1'b0))
  `VT_TEST("reset_skip_init",       600000, vt_test_reset(1'b1))
  `VT_TEST("reset_banks_open",      800000, vt_test_reset_state(VT_RS_BANKS_OPEN, 1'b0))
  `VT_TEST("reset_powerdown",       800000, vt_test_reset_state(VT_RS_POWER_DOWN, 1'b0))
  `VT_TEST("reset_selfrefresh",     800000, vt_test_reset_state(VT_RS_SELF_REFRESH, 1'b0))
  `VT_TEST("reset_mid_switch_fsp0", 1500000, vt_test_reset_state(VT_RS_SWITCH, 1'b0))
  `VT_TEST("reset_mid_switch_fsp1", 1500000, vt_test_reset_state(VT_RS_SWITCH, 1'b1))
  `VT_TEST("reset_mid_refresh",     800000, vt_test_reset_state(VT_RS_REFRESH, 1'b0))
  `VT_TEST("reset_hs_switch",       1500000, vt_test_reset_handshake(VT_HS_SWITCH))
  `VT_TEST("reset_hs_update",       800000, vt_test_reset_handshake(VT_HS_UPDATE))
  `VT_TEST("reset_hs_train",        1000000, vt_test_reset_handshake(VT_HS_TRAIN))
  `VT_TEST("reset_freq_ack",        1000000, vt_test_reset_freq_ack())
  `VT_TEST("soak",                  1000000, vt_test_soak(100000))
  `VT_TEST("soak_long",             10000000, vt_test_soak(4000000))
  `VT_TEST("soak_long_ab",          1000000, vt_test_soak(200000, 2'b01))
  `VT_TEST("soak_long_pb",          1000000, vt_test_soak(200000, 2'b10))
  `VT_TEST("soak_refpb_gap",        1000000, vt_test_soak(100000))
