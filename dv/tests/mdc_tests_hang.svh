// ============================================================================
// mdc_tests_hang.svh : all-bank refresh pairs against power-state entry
// ============================================================================

  // ==========================================================================
  // Self-refresh headroom paired with a busy channel
  // ==========================================================================
  // Both channels run row-hit streams until each owes refreshes, then
  // channel 0 goes idle while channel 1 keeps streaming. PWR0.SR_IDLE is far
  // below REF0.IDLE, so channel 0 starts its self-refresh entry while it still
  // owes a refresh, and the headroom REFABs of that entry are joined by
  // channel 1 (sections 12.4, 12.7 and 15). Channel 1 holds its traffic for
  // each joined REFAB, so the pair must go out, channel 0 must reach
  // self-refresh, and no read of channel 1 may wait a refresh interval.
  task automatic vt_test_hang_sr_headroom();
    longint interval = longint'(vt_ts[0].refiab) * longint'((vt_ts[0].tick == 0) ? 1 : vt_ts[0].tick);
    longint start;
    longint idle_at;
    longint stop_at;
    longint last_rd;
    longint worst_gap = 0;
    longint worst_at = 0;
    int     reads = 0;
    int     sre;
    int     pairs;
    int     first_sre;
    vt_cfg.ctrl = 32'd1 << CTRL_REF_EN;
    vt_cfg.ref0 = 32'h0000_FF84;
    vt_bring_up();
    vt_rv_refresh_check(1'b0);
    vt_reg_wr(REG_PWR0, {16'd40, 16'hFFFF});
    vt_reg_wr(REG_PWR1, VT_RV_PWR1_FREE);
    vt_knobs(0, 0, 100, 100);
    vt_knobs(1, 0, 100, 100);
    vt_rv_start();
    vt_rv_ctrl((32'd1 << CTRL_REF_EN) | (32'd1 << CTRL_SR_EN));

    // Streams on both channels, then channel 1 alone
    start   = vt_cycle;
    idle_at = start + 6 * interval;
    stop_at = start + 14 * interval;
    fork
      vt_rv_hit_stream(0, 0, 12, idle_at);
      vt_rv_hit_stream(1, 1, 12, stop_at);
    join_none
    while (vt_cycle < stop_at) @(posedge clk);
    vt_wait_idle(4 * int'(interval), "row-hit stream of channel 1");

    // Self-refresh entry of channel 0 and its paired headroom
    sre = vt_rv_count(0, MDC_OP_SRE, idle_at, vt_cycle);
    first_sre = vt_rv_find(0, MDC_OP_SRE, idle_at);
    pairs = 0;
    foreach (vt_rv_log[0][i])
      if (vt_rv_log[0][i].op == MDC_OP_REFAB && vt_rv_log[0][i].at >= idle_at &&
          (first_sre < 0 || vt_rv_log[0][i].at < vt_rv_log[0][first_sre].at) &&
          vt_rv_count(1, MDC_OP_REFAB, vt_rv_log[0][i].at, vt_rv_log[0][i].at + 1) == 1)
        pairs++;

    // Read gaps of channel 1 while channel 0 is idle
    last_rd = idle_at;
    foreach (vt_rv_log[1][i]) begin
      vt_rv_cmd_t c = vt_rv_log[1][i];
      if (c.op == MDC_OP_RD && c.at >= idle_at && c.at < stop_at) begin
        reads++;
        if (c.at - last_rd > worst_gap) begin
          worst_gap = c.at - last_rd;
          worst_at  = c.at;
        end
        last_rd = c.at;
      end
    end
    if (stop_at - last_rd > worst_gap) begin
      worst_gap = stop_at - last_rd;
      worst_at  = stop_at;
    end

    $display("RESULT hang_sr_headroom: channel 0 SRE %0d, paired REFAB before it %0d, channel 1 %0d reads",
             sre, pairs, reads);
    $display("RESULT hang_sr_headroom: longest wait between reads of channel 1 %0d cycles (ending cycle %0d), refresh interval %0d cycles",
             worst_gap, worst_at, interval);
    if (sre == 0) vt_fail("channel 0 never entered self-refresh after its stream ended");
    if (pairs == 0) vt_fail("no paired REFAB between the end of the stream of channel 0 and its SRE");
    if (worst_gap >= interval)
      vt_fail($sformatf("channel 1 issued no read for %0d cycles, a refresh interval is %0d", worst_gap, interval));
    vt_rv_ctrl(32'd1 << CTRL_REF_EN);
    vt_finish();
  endtask

  // ==========================================================================
  // Test list
  // ==========================================================================
  `VT_TEST("hang_sr_headroom", 400000, vt_test_hang_sr_headroom())
