// ============================================================================
// mdc_tests_fsp.svh : set-point switch tests
// ============================================================================

  // ==========================================================================
  // Set-point switch overhead
  // ==========================================================================
  // Cycles of the switch in which the sequence waits only on a programmed
  // device or PHY time are marked; the rest is controller overhead.
  bit     vt_sw_on;
  longint vt_sw_start;
  bit     vt_sw_wait [longint];
  longint vt_sw_first_new;
  bit     vt_sw_swapped;
  bit     vt_sw_clkm_ack_q;

  function automatic void vt_sw_mark(longint from, longint upto);
    for (longint c = from; c < upto; c++) vt_sw_wait[c] = 1'b1;
  endfunction

  function automatic void vt_sw_sample();
    for (int ch = 0; ch < 2; ch++) begin
      mdc_dev_model device = vt_dev(ch);
      if (phy_rd_valid[ch] || phy_wr_valid[ch]) vt_sw_mark(vt_sw_start, vt_cycle + 1);
      if (phy_cmd_valid[ch]) begin
        mdc_dev_cmd c = new();
        c.op = phy_cmd_op[5*ch+:5];
        c.ap = phy_cmd_ap[ch];
        c.ts = device.tset[device.active_sp];
        if (vt_sw_swapped && vt_sw_first_new < 0) vt_sw_first_new = vt_cycle;
        else if (!vt_sw_swapped) vt_sw_mark(vt_cycle, vt_cycle + longint'(device.reach(c)));
      end
      if (phy_freq_req[ch] != phy_freq_ack[ch]) vt_sw_wait[vt_cycle] = 1'b1;
      if (phy_train_start[ch]) vt_sw_wait[vt_cycle] = 1'b1;
    end
    if (clkm_req != clkm_ack) vt_sw_wait[vt_cycle] = 1'b1;
    if (vt_sw_clkm_ack_q && !clkm_ack) begin
      vt_sw_swapped = 1'b1;
      vt_sw_mark(vt_cycle, vt_cycle + longint'(vt_ts[1].tfc) + 1);
    end
    vt_sw_clkm_ack_q = clkm_ack;
  endfunction

  always @(posedge clk) if (vt_sw_on) vt_sw_sample();

  task automatic vt_test_fsp_switch();
    bit [31:0] status;
    int        total;
    int        overhead;
    int        n;
    vt_bring_up();
    vt_sw_first_new = -1;
    for (int i = 0; i < 100; i++)
      for (int p = 0; p < 2; p++) void'(vt_random_txn(p, pct_hit(40), 32'h0B00_0000, 16384, 15, 8));
    vt_cycles(400);
    vt_sw_on     = 1'b1;
    vt_sw_start  = vt_cycle + 1;
    vt_sc_expect = 1'b1;
    vt_reg_wr(REG_FSP_SWITCH, 32'd1);
    for (int i = 0; i < 40; i++)
      for (int p = 0; p < 2; p++) void'(vt_random_txn(p, pct_hit(40), 32'h0B00_0000, 16384, 15, 8));
    for (n = 0; n < 20000; n++) begin
      vt_reg_rd(REG_STATUS, status);
      if (!status[STATUS_SWITCH_BUSY] && vt_sw_swapped && vt_sw_first_new >= 0) break;
      if (!status[STATUS_SWITCH_BUSY] && !vt_sw_swapped && n > 50) break;
    end
    if (!vt_sw_swapped || vt_sw_first_new < 0) begin
      vt_fail($sformatf("the switch to set point 1 did not finish (STATUS %08h)", status));
      $fatal(1, "%s: switch did not finish", vt_name);
    end
    if (status[STATUS_ACTIVE_FSP_LSB+:2] != 2'd1) vt_fail("STATUS.ACTIVE_FSP is not 1 after the switch");
    for (int ch = 0; ch < 2; ch++) void'(vt_dev(ch).check_mr_table(vt_ts[1], "after the switch"));
    total    = int'(vt_sw_first_new - vt_sw_start);
    overhead = total;
    foreach (vt_sw_wait[c]) if (c >= vt_sw_start && c < vt_sw_first_new) overhead--;
    $display("RESULT switch: %0d cycles to the first command under the new set", total);
    vt_sc_check("switch to set point 1");
    vt_measure("switch_overhead_cycles", real'(overhead), 64.0, 1'b0);
    vt_wait_idle(400000, "traffic after the switch");
    vt_finish();
  endtask

  // ==========================================================================
  // Switch overhead count
  // ==========================================================================
  // The count of section 13.3, taken at the ports: the window runs from the
  // accepting APB access phase to the cycle before the first command after
  // the swap, and every cycle in it is overhead unless a command before the
  // swap holds it, a handshake request and its acknowledge differ, it is a
  // tFC cycle, or retraining is running. SWITCH_CYC must read the length of
  // the whole window.
  localparam int VT_FW_LIMIT = 64;

  bit            vt_fw_on;
  bit            vt_fw_expect;
  bit            vt_fw_trace = $test$plusargs("fsp_trace");
  int            vt_fw_count;
  int            vt_fw_closed;
  int            vt_fw_worst;
  int            vt_fw_worst_index;
  longint        vt_fw_horizon;
  longint        vt_fw_tfc_start;
  longint        vt_fw_tfc_end;
  bit            vt_fw_clkm_ack_q;
  bit    [1:0]   vt_fw_train_q;
  int            vt_fw_rd_beats [2];
  int            vt_fw_wr_beats [2];
  int            vt_fw_rd_open  [2];
  int            vt_fw_wr_open  [2];
  int            vt_fw_dev_fsp  [2];
  int            vt_fw_active;
  bit    [31:0]  vt_fw_ctrl;

  // Maintenance events per channel
  int            vt_fw_ref_cnt   [2];
  int            vt_fw_train_cnt [2];
  int            vt_fw_ref_at_train [2];
  longint        vt_fw_train_t   [2];
  int            vt_fw_pdx_cnt   [2];
  longint        vt_fw_pdx_t     [2];
  longint        vt_fw_sre_t     [2];
  longint        vt_fw_srx_t     [2];
  longint        vt_fw_cmd_t     [2];
  longint        vt_fw_act_t     [2];
  longint        vt_fw_refpb_t   [2];
  longint        vt_fw_rd_t      [2];
  bit            vt_fw_refpb_open [2];
  int            vt_fw_interleaved [2];
  int            vt_fw_refpb_cnt [2];
  longint        vt_fw_log_t     [2] [$];

  // Per switch, by index
  int            vt_fw_from     [int];
  int            vt_fw_target   [int];
  longint        vt_fw_accept   [int];
  int            vt_fw_accept_debt [2] [int];
  longint        vt_fw_freq     [int];
  longint        vt_fw_swap     [int];
  longint        vt_fw_first    [int];
  int            vt_fw_total    [int];
  int            vt_fw_over     [int];
  int            vt_fw_refs     [int];
  int            vt_fw_trains   [int];

  // Switch before its PHY handshake, per channel
  int            vt_fw_pre_sw;
  int            vt_fw_prea     [2];
  longint        vt_fw_prea_t   [2];
  int            vt_fw_late     [2];
  int            vt_fw_mrw_n    [2];
  longint        vt_fw_mrw_t    [2];
  longint        vt_fw_mrw_floor [2];
  bit    [15:0]  vt_fw_mrw_exp  [2] [$];

  // Timing sets as committed, which a switch must use
  mdc_timing_set vt_fw_commit   [MDC_NUM_FSP];

  function automatic void vt_fw_reset_monitor();
    vt_fw_count       = 0;
    vt_fw_closed      = 0;
    vt_fw_worst       = -1;
    vt_fw_horizon     = 0;
    vt_fw_tfc_start   = 0;
    vt_fw_tfc_end     = 0;
    vt_fw_pre_sw      = -1;
    vt_fw_active      = 0;
    vt_fw_clkm_ack_q  = 1'b0;
    vt_fw_train_q     = '0;
    for (int ch = 0; ch < 2; ch++) begin
      vt_fw_rd_beats[ch] = 0;
      vt_fw_wr_beats[ch] = 0;
      vt_fw_rd_open[ch]  = 0;
      vt_fw_wr_open[ch]  = 0;
      vt_fw_dev_fsp[ch]  = 0;
      vt_fw_ref_cnt[ch]  = 0;
      vt_fw_train_cnt[ch] = 0;
      vt_fw_pdx_cnt[ch]  = 0;
      vt_fw_pdx_t[ch]    = -1;
      vt_fw_sre_t[ch]    = -1;
      vt_fw_srx_t[ch]    = -1;
      vt_fw_cmd_t[ch]    = -1;
      vt_fw_act_t[ch]    = -1000000;
      vt_fw_rd_t[ch]     = -1000000;
      vt_fw_refpb_open[ch] = 1'b0;
      vt_fw_interleaved[ch] = 0;
      vt_fw_refpb_cnt[ch] = 0;
    end
    for (int sp = 0; sp < MDC_NUM_FSP; sp++) vt_fw_commit[sp] = vt_ts[sp].copy();
  endfunction

  // Hold of a command in the table of section 13.3, in cycles of its own set
  function automatic longint vt_fw_hold(bit [4:0] op, bit ap, mdc_timing_set t, bit refpb_faw);
    int unsigned h = mdc_dev_model::ca_cycles(op, t);
    case (op)
      MDC_OP_ACT: h = vt_fw_max(h, '{t.trcd, t.tras, t.trc, t.trrd, t.tfaw, 0, 0, 0});
      MDC_OP_RD: h = vt_fw_max(h, '{t.tccdl, t.tccds, t.trtw, t.trtp, t.rwin + 1,
                                    t.rdly + t.rwin + 2, ap ? t.trdaact : 0, 0});
      MDC_OP_WR, MDC_OP_MWR: h = vt_fw_max(h, '{t.tccdl, t.tccds, t.tccdmw, t.twtrl, t.twtrs, t.twtp,
                                                t.wdly + 2, ap ? t.twraact : 0});
      MDC_OP_PRE: h = vt_fw_max(h, '{t.trppb, t.tppd, 0, 0, 0, 0, 0, 0});
      MDC_OP_PREA: h = vt_fw_max(h, '{t.trpab, t.tppd, 0, 0, 0, 0, 0, 0});
      MDC_OP_REFAB: h = vt_fw_max(h, '{t.trfcab, 0, 0, 0, 0, 0, 0, 0});
      MDC_OP_REFPB: h = vt_fw_max(h, '{t.trfcpb, t.tpbr2pbr, t.tpbr2act, refpb_faw ? t.trrd : 0,
                                       refpb_faw ? t.tfaw : 0, 0, 0, 0});
      MDC_OP_MRW: h = vt_fw_max(h, '{t.tmrw, t.tmrd, 0, 0, 0, 0, 0, 0});
      MDC_OP_MRR: h = vt_fw_max(h, '{t.tmrw, t.tmrd, t.rwin + 1, t.rdly + t.rwin + 2, 0, 0, 0, 0});
      MDC_OP_PDE: h = vt_fw_max(h, '{t.tcke, 0, 0, 0, 0, 0, 0, 0});
      MDC_OP_PDX: h = vt_fw_max(h, '{t.txp, 0, 0, 0, 0, 0, 0, 0});
      MDC_OP_SRE: h = vt_fw_max(h, '{t.tsr, 0, 0, 0, 0, 0, 0, 0});
      MDC_OP_SRX: h = vt_fw_max(h, '{t.txsr, 0, 0, 0, 0, 0, 0, 0});
      MDC_OP_ZQS: h = vt_fw_max(h, '{t.tzqcal, 0, 0, 0, 0, 0, 0, 0});
      MDC_OP_ZQL: h = vt_fw_max(h, '{t.tzqlat, 0, 0, 0, 0, 0, 0, 0});
      default: ;
    endcase
    return longint'(h);
  endfunction

  function automatic int unsigned vt_fw_max(int unsigned first, int unsigned values[8]);
    int unsigned m = first;
    foreach (values[i]) if (values[i] > m) m = values[i];
    return m;
  endfunction

  // --------------------------------------------------------------------------
  // Acceptance of an FSP_SWITCH write
  // --------------------------------------------------------------------------
  function automatic void vt_fw_open(int target, longint c);
    int            n = vt_fw_count;
    mdc_timing_set s = vt_fw_commit[target];
    vt_fw_from[n]   = vt_fw_active;
    vt_fw_target[n] = target;
    vt_fw_accept[n] = c;
    for (int ch = 0; ch < 2; ch++) vt_fw_accept_debt[ch][n] = vt_fw_debt(ch);
    vt_fw_freq[n]   = -1;
    vt_fw_swap[n]   = -1;
    vt_fw_first[n]  = -1;
    vt_fw_total[n]  = 0;
    vt_fw_over[n]   = 0;
    vt_fw_refs[n]   = 0;
    vt_fw_trains[n] = 0;
    vt_fw_pre_sw    = n;
    for (int ch = 0; ch < 2; ch++) begin
      int cur = vt_fw_dev_fsp[ch];
      int other = 1 - cur;
      vt_fw_prea[ch]   = 0;
      vt_fw_prea_t[ch] = -1;
      vt_fw_late[ch]   = 0;
      vt_fw_mrw_n[ch]  = 0;
      vt_fw_mrw_t[ch]  = -1;
      vt_fw_mrw_floor[ch] = -1;
      vt_fw_mrw_exp[ch].delete();
      vt_fw_mrw_exp[ch].push_back({8'd16, 8'((cur << 2) | other)});
      for (int i = 0; i < int'(s.mr_count) && i < TSET_MR_ENTRIES; i++)
        vt_fw_mrw_exp[ch].push_back({s.mr_addr[i], s.mr_op[i]});
      vt_fw_mrw_exp[ch].push_back({8'd16, 8'((other << 2) | other)});
    end
    vt_fw_count++;
    if (vt_fw_trace) $display("TRACE fsp switch %0d to set point %0d accepted, counting from cycle %0d", n, target, c);
  endfunction

  // --------------------------------------------------------------------------
  // Commands of the switch before its PHY handshake
  // --------------------------------------------------------------------------
  // Spacing from a command to a later MRW on its channel
  function automatic longint vt_fw_to_mrw(bit [4:0] op, mdc_timing_set s);
    int unsigned v = mdc_dev_model::ca_cycles(op, s);
    case (op)
      MDC_OP_MRW, MDC_OP_MRR: v = mdc_dev_model::max2(v, s.tmrw);
      MDC_OP_PRE:             v = mdc_dev_model::max2(v, s.trppb);
      MDC_OP_PREA:            v = mdc_dev_model::max2(v, s.trpab);
      MDC_OP_REFAB:           v = mdc_dev_model::max2(v, s.trfcab);
      MDC_OP_PDX:             v = mdc_dev_model::max2(v, s.txp);
      MDC_OP_SRX:             v = mdc_dev_model::max2(v, s.txsr);
      MDC_OP_ZQL:             v = mdc_dev_model::max2(v, s.tzqlat);
      default: ;
    endcase
    return longint'(v);
  endfunction

  // Each MRW after the first goes out on its first legal cycle, at least two
  // cycles after the one before. A calibration command between two MRWs
  // (a ZQL after a ZQS issued before the switch) moves that cycle.
  function automatic void vt_fw_pre_command(int ch, bit [4:0] op, bit [7:0] mra, bit [7:0] mrop, longint c);
    int            n = vt_fw_pre_sw;
    mdc_timing_set s = vt_dev(ch).tset[vt_dev(ch).active_sp];
    if (op == MDC_OP_PREA) begin
      vt_fw_prea[ch]++;
      vt_fw_prea_t[ch] = c;
    end
    if (op == MDC_OP_REFAB || op == MDC_OP_REFPB) vt_fw_refs[n]++;
    if (vt_fw_prea[ch] > 0 && (op == MDC_OP_ACT || mdc_dev_model::is_col(op))) vt_fw_late[ch]++;
    if (op != MDC_OP_MRW) begin
      if (vt_fw_mrw_n[ch] > 0 && c + vt_fw_to_mrw(op, s) > vt_fw_mrw_floor[ch])
        vt_fw_mrw_floor[ch] = c + vt_fw_to_mrw(op, s);
      return;
    end
    if (vt_fw_prea[ch] == 0) vt_fail($sformatf("switch %0d channel %0d: MRW before the PREA (section 13.1)", n, ch));
    else if (vt_fw_mrw_n[ch] == 0 && c < vt_fw_prea_t[ch] + longint'(s.trpab))
      vt_fail($sformatf("switch %0d channel %0d: first MRW %0d cycles after the PREA, tRPab is %0d", n, ch,
                        c - vt_fw_prea_t[ch], s.trpab));
    if (vt_fw_mrw_n[ch] > 0) begin
      longint gap = (vt_fw_to_mrw(MDC_OP_MRW, s) < 2) ? 2 : vt_fw_to_mrw(MDC_OP_MRW, s);
      longint earliest = vt_fw_mrw_t[ch] + gap;
      if (vt_fw_mrw_floor[ch] > earliest) begin
        earliest = vt_fw_mrw_floor[ch];
        $display("NOTE switch %0d channel %0d: MRW %0d held to cycle %0d by another command after the MRW before", n,
                 ch, vt_fw_mrw_n[ch], earliest);
      end
      if (c != earliest)
        vt_fail($sformatf("switch %0d channel %0d: MRW %0d %0d cycles after the one before, earliest is %0d", n, ch,
                          vt_fw_mrw_n[ch], c - vt_fw_mrw_t[ch], earliest - vt_fw_mrw_t[ch]));
    end
    vt_fw_mrw_floor[ch] = -1;
    if (vt_fw_mrw_exp[ch].size() == 0)
      vt_fail($sformatf("switch %0d channel %0d: extra MRW MR%0d %02h", n, ch, mra, mrop));
    else begin
      bit [15:0] e = vt_fw_mrw_exp[ch].pop_front();
      if (e != {mra, mrop})
        vt_fail($sformatf("switch %0d channel %0d: MRW %0d writes MR%0d %02h, expected MR%0d %02h", n, ch,
                          vt_fw_mrw_n[ch], mra, mrop, e[15:8], e[7:0]));
    end
    vt_fw_mrw_n[ch]++;
    vt_fw_mrw_t[ch] = c;
  endfunction

  // PHY handshake of the switch: the MRW list is complete and the target is
  // the one written.
  function automatic void vt_fw_freq_start(longint c);
    int n = vt_fw_pre_sw;
    vt_fw_freq[n] = c;
    for (int ch = 0; ch < 2; ch++) begin
      if (vt_fw_mrw_exp[ch].size() != 0)
        vt_fail($sformatf("switch %0d channel %0d: %0d MRW missing at the frequency change", n, ch,
                          vt_fw_mrw_exp[ch].size()));
      if (vt_fw_prea[ch] == 0) vt_fail($sformatf("switch %0d channel %0d: no PREA (section 13.1)", n, ch));
      if (vt_fw_late[ch] != 0)
        vt_fail($sformatf("switch %0d channel %0d: %0d traffic commands after the PREA", n, ch, vt_fw_late[ch]));
      if (!phy_freq_req[ch] || phy_freq_fsp[2*ch+:2] != 2'(vt_fw_target[n]))
        vt_fail($sformatf("switch %0d channel %0d: phy_freq_req %0d phy_freq_fsp %0d, target %0d", n, ch,
                          phy_freq_req[ch], phy_freq_fsp[2*ch+:2], vt_fw_target[n]));
      vt_fw_dev_fsp[ch] = 1 - vt_fw_dev_fsp[ch];
    end
    vt_fw_pre_sw = -1;
  endfunction

  // --------------------------------------------------------------------------
  // First command under the new set
  // --------------------------------------------------------------------------
  function automatic void vt_fw_close(int n, longint c);
    vt_fw_first[n] = c;
    vt_fw_closed++;
    if (vt_fw_over[n] > vt_fw_worst) begin
      vt_fw_worst       = vt_fw_over[n];
      vt_fw_worst_index = n;
    end
    $display("RESULT switch %0d set point %0d to %0d: %0d cycles to the first command under the new set, %0d waits, %0d overhead",
             n, vt_fw_from[n], vt_fw_target[n], vt_fw_total[n], vt_fw_total[n] - vt_fw_over[n], vt_fw_over[n]);
    if (vt_fw_over[n] > VT_FW_LIMIT)
      vt_fail($sformatf("switch %0d overhead %0d cycles, limit %0d", n, vt_fw_over[n], VT_FW_LIMIT));
  endfunction

  // --------------------------------------------------------------------------
  // Maintenance events and REFPB inside four-activate windows
  // --------------------------------------------------------------------------
  // A REFPB counts as interleaved when an ACT lies within tFAW before it and
  // another within tFAW after it.
  function automatic void vt_fw_event(int ch, bit [4:0] op, longint c, mdc_timing_set s);
    if (op == MDC_OP_REFAB || op == MDC_OP_REFPB) vt_fw_ref_cnt[ch]++;
    if (op == MDC_OP_RD) vt_fw_rd_t[ch] = c;
    if (op == MDC_OP_PDX) begin
      vt_fw_pdx_cnt[ch]++;
      vt_fw_pdx_t[ch] = c;
    end
    if (op == MDC_OP_SRE) vt_fw_sre_t[ch] = c;
    if (op == MDC_OP_SRX) vt_fw_srx_t[ch] = c;
    if (op == MDC_OP_REFPB) begin
      vt_fw_refpb_cnt[ch]++;
      vt_fw_refpb_t[ch]    = c;
      vt_fw_refpb_open[ch] = (c - vt_fw_act_t[ch] < longint'(s.tfaw));
    end
    if (op == MDC_OP_ACT) begin
      if (vt_fw_refpb_open[ch] && c - vt_fw_refpb_t[ch] < longint'(s.tfaw)) vt_fw_interleaved[ch]++;
      vt_fw_refpb_open[ch] = 1'b0;
      vt_fw_act_t[ch] = c;
    end
    vt_fw_cmd_t[ch] = c;
    vt_fw_log_t[ch].push_back(c);
    if (vt_fw_log_t[ch].size() > 64) void'(vt_fw_log_t[ch].pop_front());
  endfunction

  // --------------------------------------------------------------------------
  // Every cycle
  // --------------------------------------------------------------------------
  function automatic void vt_fw_sample();
    longint c = vt_cycle;
    bit     wait_now;
    bit     handshake = 1'b0;
    bit     training = 1'b0;
    bit     data = 1'b0;

    // APB write to FSP_SWITCH in its completing access phase
    if (apb_psel && apb_penable && apb_pready && apb_pwrite && apb_pstrb[0] && apb_pprot[0] &&
        apb_paddr[11:2] == REG_FSP_SWITCH[11:2] && vt_fw_expect) begin
      vt_fw_expect = 1'b0;
      vt_fw_open(int'(apb_pwdata[1:0]), c);
    end

    // Swap: the first cycle with clkm_ack low after the clock change
    if (vt_fw_clkm_ack_q && !clkm_ack) begin
      for (int n = vt_fw_closed; n < vt_fw_count; n++)
        if (vt_fw_swap[n] < 0 && vt_fw_freq[n] >= 0) begin
          int unsigned tfc = vt_dev(0).tset[vt_dev(0).active_sp].tfc;
          vt_fw_swap[n]   = c + 1;
          vt_fw_active    = vt_fw_target[n];
          vt_fw_tfc_start = c + 1;
          vt_fw_tfc_end   = c + 1 + ((tfc == 0) ? 64'd1 : longint'(tfc));
          if (u_clkm.current_ps != u_clkm.period_ps[vt_fw_target[n]])
            vt_fail($sformatf("switch %0d: clock period %0d ps after the swap, set point %0d has %0d ps", n,
                              u_clkm.current_ps, vt_fw_target[n], u_clkm.period_ps[vt_fw_target[n]]));
        end
    end
    if (clkm_req && !vt_fw_clkm_ack_q && !clkm_ack && vt_fw_count > 0 && clkm_fsp != 2'(vt_fw_target[vt_fw_count-1]))
      vt_fail($sformatf("clkm_fsp %0d, switch target %0d", clkm_fsp, vt_fw_target[vt_fw_count-1]));
    vt_fw_clkm_ack_q = clkm_ack;

    // Frequency change of the switch in progress
    if (vt_fw_pre_sw >= 0 && (phy_freq_req != '0)) vt_fw_freq_start(c);

    // Commands
    for (int ch = 0; ch < 2; ch++) begin
      if (phy_cmd_valid[ch]) begin
        mdc_dev_model device = vt_dev(ch);
        mdc_dev_cmd   cmd = new();
        bit [4:0]     op = phy_cmd_op[5*ch+:5];
        longint       hold;
        cmd.op = op;
        cmd.ap = mdc_dev_model::is_col(op) ? phy_cmd_ap[ch] : 1'b0;
        cmd.ts = device.tset[device.active_sp];
        hold   = vt_fw_hold(op, cmd.ap, cmd.ts, vt_fw_ctrl[CTRL_REFPB_FAW]);
        if (c + hold > vt_fw_horizon) vt_fw_horizon = c + hold;
        if (op == MDC_OP_RD || op == MDC_OP_MRR) vt_fw_rd_open[ch]++;
        if (mdc_dev_model::is_wr(op)) vt_fw_wr_open[ch]++;
        for (int n = vt_fw_closed; n < vt_fw_count; n++) begin
          if (vt_fw_swap[n] >= 0 && vt_fw_first[n] < 0) vt_fw_close(n, c);
          else if (vt_fw_freq[n] >= 0 && vt_fw_swap[n] < 0)
            vt_fail($sformatf("switch %0d channel %0d: %s between the PHY handshake and the swap", n, ch,
                              mdc_dev_model::op_name(op)));
        end
        if (vt_fw_pre_sw >= 0 && c >= vt_fw_accept[vt_fw_pre_sw])
          vt_fw_pre_command(ch, op, phy_cmd_mra[8*ch+:8], phy_cmd_mrop[8*ch+:8], c);
        vt_fw_event(ch, op, c, cmd.ts);
      end
      if (phy_freq_req[ch] != phy_freq_ack[ch]) handshake = 1'b1;
      if (phy_train_start[ch] || phy_train_done[ch]) training = 1'b1;
      if (vt_fw_rd_open[ch] > 0 || vt_fw_wr_open[ch] > 0) data = 1'b1;
      if (phy_train_start[ch] && !vt_fw_train_q[ch]) begin
        vt_fw_train_cnt[ch]++;
        vt_fw_train_t[ch]      = c;
        vt_fw_ref_at_train[ch] = vt_fw_ref_cnt[ch];
      end
      if (phy_train_start[ch] && !vt_fw_train_q[ch])
        for (int n = vt_fw_closed; n < vt_fw_count; n++) begin
          vt_fw_trains[n]++;
          if (vt_fw_swap[n] < 0 && c > vt_fw_accept[n])
            vt_fail($sformatf("switch %0d channel %0d: retraining started before the swap (section 13.4)", n, ch));
        end
      vt_fw_train_q[ch] = phy_train_start[ch];
    end
    if (clkm_req != clkm_ack) handshake = 1'b1;

    wait_now = handshake || training || c < vt_fw_horizon || (c >= vt_fw_tfc_start && c < vt_fw_tfc_end);
    for (int n = vt_fw_closed; n < vt_fw_count; n++)
      if (vt_fw_first[n] < 0 && c >= vt_fw_accept[n]) begin
        vt_fw_total[n]++;
        if (!wait_now) vt_fw_over[n]++;
        if (vt_fw_trace)
          $display("TRACE fsp switch %0d cycle %0d %s%s%s%s%s%s", n, c, wait_now ? "wait" : "OVERHEAD",
                   data ? " data" : "", handshake ? " handshake" : "", training ? " training" : "",
                   (c < vt_fw_horizon) ? " hold" : "", (c >= vt_fw_tfc_start && c < vt_fw_tfc_end) ? " tFC" : "");
      end

    // Beats close their bursts after this cycle is counted
    for (int ch = 0; ch < 2; ch++) begin
      if (phy_rd_valid[ch] && ++vt_fw_rd_beats[ch] % 2 == 0 && vt_fw_rd_open[ch] > 0) vt_fw_rd_open[ch]--;
      if (phy_wr_valid[ch] && ++vt_fw_wr_beats[ch] % 2 == 0 && vt_fw_wr_open[ch] > 0) vt_fw_wr_open[ch]--;
    end
  endfunction

  always @(posedge clk) if (rst_n && vt_fw_on) vt_fw_sample();

  // ==========================================================================
  // Background traffic
  // ==========================================================================
  bit        vt_fw_traffic_on;
  int        vt_fw_depth = 6;
  int        vt_fw_wr_pct = 35;
  int        vt_fw_span = 65536;
  bit [31:0] vt_fw_base = 32'h0D00_0000;

  task automatic vt_fw_traffic(int p);
    while (vt_fw_traffic_on) begin
      if (get_agent(p).outstanding() < vt_fw_depth)
        void'(vt_random_txn(p, pct_hit(vt_fw_wr_pct), vt_fw_base + 32'(p) * 32'h0010_0000, vt_fw_span, 15, 8));
      vt_cycles(3);
    end
  endtask

  task automatic vt_fw_traffic_start();
    if (vt_fw_traffic_on) return;
    vt_fw_traffic_on = 1'b1;
    fork
      vt_fw_traffic(0);
      vt_fw_traffic(1);
      vt_fw_traffic(2);
      vt_fw_traffic(3);
    join_none
  endtask

  task automatic vt_fw_traffic_stop();
    vt_fw_traffic_on = 1'b0;
    vt_cycles(8);
  endtask

  // ==========================================================================
  // Bring-up with maintenance
  // ==========================================================================
  localparam bit [31:0] VT_FW_PWR0 = {16'd700, 16'd48};
  localparam bit [31:0] VT_FW_CAL0 = {16'd40, 16'd200};
  localparam bit [31:0] VT_FW_CAL_OFF = {16'd256, 16'hFFFF};

  function automatic bit [31:0] vt_fw_bit(int b);
    return 32'd1 << b;
  endfunction

  // The enables are written after the registers they use. REF_EN is left out
  // of the bring-up, so that the refresh check starts just before the write
  // that sets it and the controller has no refresh the model did not see.
  task automatic vt_fw_start(bit [31:0] enables, bit [31:0] cal0 = VT_FW_CAL0, bit [31:0] cal1 = VT_FW_CAL_OFF);
    bit [31:0] ctrl = vt_cfg.ctrl | vt_fw_bit(CTRL_SKIP_INIT) | enables;
    vt_cfg.ctrl[CTRL_REF_EN] = 1'b0;
    vt_bring_up();
    vt_cfg.ctrl = ctrl & ~vt_fw_bit(CTRL_SKIP_INIT);
    vt_fw_ctrl  = ctrl;
    vt_reg_wr(REG_PWR0, VT_FW_PWR0);
    vt_reg_wr(REG_CAL0, cal0);
    vt_reg_wr(REG_CAL1, cal1);
    vt_reg_wr(REG_IRQ_STATUS, 32'h3FF);
    vt_fw_reset_monitor();
    u_clkm.random_delays = 1'b1;
    vt_fw_on = 1'b1;
    if (ctrl[CTRL_REF_EN])
      for (int ch = 0; ch < 2; ch++) vt_dev(ch).start_refresh_check($time, ctrl[CTRL_REF_PB], int'(vt_cfg.ref0[3:0]),
                                                                     int'(vt_cfg.ref0[7:4]));
    vt_reg_wr(REG_CTRL, ctrl);
  endtask

  // ==========================================================================
  // One switch
  // ==========================================================================
  // Requests the switch, optionally writes a refused second request while it
  // runs, waits for the first command under the new set and compares the
  // elapsed count with SWITCH_CYC.
  //
  // With the drain gate set, the FSP_SWITCH write starts in a cycle that
  // follows an RD on either channel by at most one cycle. The write is
  // accepted two or three cycles later, within RDLY of that RD, so the switch
  // always has read data to drain. A switch requested with nothing in flight,
  // as in the blackout of a refresh that the other channel joined, has no
  // drain at all.
  bit       vt_fw_refuse_check;
  bit [3:0] vt_fw_mid_commit;
  bit       vt_fw_drain_gate;

  task automatic vt_fw_switch(int target, int limit = 200000);
    bit [31:0] status;
    bit [31:0] value;
    bit [31:0] irq_bits;
    int        n = vt_fw_count;
    int        waited = 0;

    vt_reg_rd(REG_STATUS, status);
    if (status[STATUS_SWITCH_BUSY]) vt_fail("a switch is still in progress before the request");
    if (vt_fw_drain_gate) begin
      bit found = 1'b0;
      for (waited = 0; waited < limit && !found; waited++) begin
        @(posedge clk);
        for (int ch = 0; ch < 2; ch++) if (vt_cycle - vt_fw_rd_t[ch] <= 1) found = 1'b1;
      end
      if (!found) begin
        vt_fail($sformatf("switch %0d: no RD on either channel within %0d cycles", n, limit));
        $fatal(1, "%s: no traffic before the switch", vt_name);
      end
      $display("NOTE switch %0d requested at cycle %0d, %0d cycles after the RD it waited for", n, vt_cycle,
               vt_cycle - ((vt_fw_rd_t[0] > vt_fw_rd_t[1]) ? vt_fw_rd_t[0] : vt_fw_rd_t[1]));
      waited = 0;
    end
    vt_fw_expect = 1'b1;
    vt_reg_wr(REG_FSP_SWITCH, 32'(target));
    vt_cycles(1);
    if (vt_fw_count != n + 1) begin
      vt_fail($sformatf("the write to FSP_SWITCH for set point %0d was not seen", target));
      $fatal(1, "%s: switch request lost", vt_name);
    end

    // A second request while the first runs is refused.
    if (vt_fw_refuse_check) begin
      vt_reg_wr(REG_IRQ_STATUS, vt_fw_bit(IRQ_SWITCH_REFUSED));
      vt_reg_rd(REG_STATUS, status);
      if (status[STATUS_SWITCH_BUSY]) begin
        vt_reg_wr(REG_FSP_SWITCH, 32'((target + 1) % MDC_NUM_FSP));
        vt_reg_rd(REG_IRQ_STATUS, irq_bits);
        vt_reg_rd(REG_FSP_SWITCH, value);
        if (!irq_bits[IRQ_SWITCH_REFUSED]) vt_fail($sformatf("switch %0d: second request not refused", n));
        if (value[1:0] != 2'(target) || !value[8])
          vt_fail($sformatf("switch %0d: FSP_SWITCH reads %08h after a refused request", n, value));
      end else $display("NOTE switch %0d finished before the second request could be made", n);
    end

    // A commit of the target while the switch runs is held.
    if (vt_fw_mid_commit != 0) begin
      vt_reg_wr(REG_COMMIT, 32'(vt_fw_mid_commit));
      vt_reg_rd(REG_STATUS, status);
      vt_reg_rd(REG_COMMIT, value);
      $display("RESULT switch %0d: COMMIT %0h written during the switch, STATUS.COMMIT_HELD %0d, COMMIT reads %0h", n,
               vt_fw_mid_commit, status[STATUS_COMMIT_HELD], value[3:0]);
      if (!status[STATUS_COMMIT_HELD] || value[3:0] != vt_fw_mid_commit)
        vt_fail($sformatf("switch %0d: the commit of the target is not held (section 5.5)", n));
    end

    while (vt_fw_first[n] < 0) begin
      @(posedge clk);
      if (++waited > limit) begin
        vt_fail($sformatf("switch %0d to set point %0d: no command under the new set within %0d cycles", n, target,
                          limit));
        $fatal(1, "%s: switch did not finish", vt_name);
      end
    end
    vt_cycles(4);

    vt_reg_rd(REG_SWITCH_CYC, value);
    $display("RESULT switch %0d: %0d cycles elapsed, %0d of them overhead, SWITCH_CYC %0d", n, vt_fw_total[n],
             vt_fw_over[n], value[15:0]);
    if (int'(value[15:0]) != ((vt_fw_total[n] > 32'hFFFF) ? 32'hFFFF : vt_fw_total[n]))
      vt_fail($sformatf("switch %0d: SWITCH_CYC %0d, elapsed count %0d (section 13.3)", n, value[15:0],
                        vt_fw_total[n]));
    do vt_reg_rd(REG_STATUS, status); while (status[STATUS_SWITCH_BUSY] && ++waited < limit);
    if (status[STATUS_ACTIVE_FSP_LSB+:2] != 2'(target))
      vt_fail($sformatf("switch %0d: STATUS.ACTIVE_FSP %0d, target %0d", n, status[STATUS_ACTIVE_FSP_LSB+:2], target));
    if (status[STATUS_COMMIT_HELD]) vt_fail($sformatf("switch %0d: STATUS.COMMIT_HELD still set after the switch", n));
    vt_reg_rd(REG_IRQ_STATUS, irq_bits);
    if (!irq_bits[IRQ_SWITCH_DONE]) vt_fail($sformatf("switch %0d: IRQ_STATUS.SWITCH_DONE not set", n));
    vt_reg_wr(REG_IRQ_STATUS, irq_bits & (vt_fw_bit(IRQ_SWITCH_DONE) | vt_fw_bit(IRQ_SWITCH_REFUSED)));
    for (int ch = 0; ch < 2; ch++)
      if (vt_dev(ch).check_mr_table(vt_fw_commit[target], $sformatf("after switch %0d", n)) != 0)
        vt_fail($sformatf("switch %0d channel %0d: device FSP does not hold the committed table", n, ch));
  endtask

  // Switches done, worst overhead, clock changes and models
  function automatic void vt_fw_summary(int expected);
    $display("RESULT %s: %0d switches, worst overhead %0d cycles (switch %0d), limit %0d, %0d clock changes",
             vt_name, vt_fw_closed, vt_fw_worst, vt_fw_worst_index, VT_FW_LIMIT, u_clkm.switches);
    if (vt_fw_closed != expected) vt_fail($sformatf("%0d switches finished, %0d expected", vt_fw_closed, expected));
    if (u_clkm.switches != expected)
      vt_fail($sformatf("the clock manager changed the period %0d times for %0d switches", u_clkm.switches, expected));
    for (int ch = 0; ch < 2; ch++) vt_dev(ch).print_status();
  endfunction

  // Wait until a channel reports the power state, or give up after a limit
  task automatic vt_fw_wait_pstate(int ch, int state, int limit, output bit reached);
    bit [31:0] status;
    reached = 1'b0;
    for (int i = 0; i < limit && !reached; i += 40) begin
      vt_cycles(40);
      vt_reg_rd(REG_STATUS, status);
      reached = (int'(status[STATUS_PSTATE_LSB+2*ch+:2]) == state);
    end
  endtask

  // ==========================================================================
  // Every ordered pair of set points under traffic
  // ==========================================================================
  // The order 0-1-2-3-0-2-1-3-2-0-3-1-0 takes each of the twelve ordered pairs
  // once. Every third switch starts from a power state.
  //
  // An idle channel pulls refreshes in and keeps its idle time across them,
  // so it can pass SR_IDLE before it is first quiet and go straight to
  // self-refresh. The rounds that start from power-down therefore raise
  // SR_IDLE above their wait and restore it after the switch.
  localparam bit [31:0] VT_FW_PWR0_PD = {16'hFFFF, VT_FW_PWR0[15:0]};

  task automatic vt_test_fsp_all_pairs();
    int order[] = '{1, 2, 3, 0, 2, 1, 3, 2, 0, 3, 1, 0};
    int pairs_seen[4][4];
    vt_cfg.ctrl = vt_fw_bit(CTRL_REF_EN);
    vt_fw_start(vt_fw_bit(CTRL_PD_EN) | vt_fw_bit(CTRL_SR_EN) | vt_fw_bit(CTRL_ZQ_EN));
    vt_fw_traffic_start();
    vt_cycles(1500);
    foreach (order[i]) begin
      int from = vt_fw_active;
      bit power_down = (i % 6 == 5);
      if (i % 3 == 2) begin
        bit    reached;
        string state;
        if (power_down) vt_reg_wr(REG_PWR0, VT_FW_PWR0_PD);
        vt_fw_traffic_stop();
        vt_wait_idle(200000, "traffic before a power state");
        vt_fw_wait_pstate(i % 2, power_down ? 1 : 2, 20000, reached);
        state = power_down ? "in power-down" : "in self-refresh";
        if (!reached) state = "active (state not reached)";
        $display("NOTE switch %0d requested with channel %0d %s", i, i % 2, state);
        if (!reached) vt_fail($sformatf("channel %0d did not reach the power state before switch %0d", i % 2, i));
        vt_fw_traffic_start();
      end
      vt_fw_switch(order[i]);
      if (power_down) vt_reg_wr(REG_PWR0, VT_FW_PWR0);
      pairs_seen[from][order[i]]++;
      vt_cycles(1200 + int'($urandom_range(800)));
    end
    vt_fw_traffic_stop();
    vt_wait_idle(400000, "traffic after the switches");
    for (int a = 0; a < 4; a++)
      for (int b = 0; b < 4; b++)
        if (a != b && (pairs_seen[a][b] != 1 || u_clkm.pairs[a][b] != 1))
          vt_fail($sformatf("pair %0d to %0d: %0d switches, %0d clock changes", a, b, pairs_seen[a][b],
                            u_clkm.pairs[a][b]));
    vt_fw_summary(order.size());
    vt_finish();
  endtask

  // ==========================================================================
  // Switches requested back to back
  // ==========================================================================
  // Each request follows the end of the one before at once, a second request
  // during each switch is refused, and two switches target the set point that
  // is already active. Post-switch retraining is on.
  task automatic vt_test_fsp_back_to_back();
    int order[] = '{3, 3, 1, 2, 0, 0, 2, 3, 1, 0};
    vt_cfg.ctrl = vt_fw_bit(CTRL_REF_EN);
    vt_fw_start(vt_fw_bit(CTRL_PD_EN) | vt_fw_bit(CTRL_SR_EN) | vt_fw_bit(CTRL_ZQ_EN) | vt_fw_bit(CTRL_TRAIN_EN));
    vt_fw_traffic_start();
    vt_cycles(1000);
    vt_fw_refuse_check = 1'b1;
    foreach (order[i]) begin
      vt_fw_switch(order[i]);
      if (vt_fw_trains[vt_fw_count-1] != 2)
        vt_fail($sformatf("switch %0d: %0d retraining starts before the first command, 2 expected", vt_fw_count - 1,
                          vt_fw_trains[vt_fw_count-1]));
    end
    vt_fw_refuse_check = 1'b0;
    vt_fw_traffic_stop();
    vt_wait_idle(400000, "traffic after the switches");
    vt_fw_summary(order.size());
    vt_finish();
  endtask

  // ==========================================================================
  // Refresh debt of the model
  // ==========================================================================
  // The model counts a refresh as due one tick late, so the debt includes
  // the tick in progress (as in the maintenance tests).
  function automatic int vt_fw_debt(int ch);
    return vt_mt_debt(ch);
  endfunction

  // Under saturating traffic the debt reaches POSTPONE after POSTPONE+1
  // refresh intervals at most, so a wait of four times that is ample.
  function automatic int vt_fw_debt_limit(int postpone);
    mdc_timing_set s = vt_ts[vt_fw_active];
    return 4 * (postpone + 1) * int'(s.refiab) * ((s.tick == 0) ? 1 : int'(s.tick));
  endfunction

  // A switch moves the phase of the shared tick counter, so the block can
  // count a refresh as due up to one tick before the nominal due time of the
  // model (Interface Specification, section 12.1). The early count takes
  // every nominal due that lies within one tick ahead.
  function automatic int vt_fw_due_early(int ch);
    mdc_dev_model d = vt_dev(ch);
    longint       horizon = longint'($time) + d.tick_ps();
    longint       due = d.ref_due;
    longint       step = d.interval_ps();
    for (longint at = d.next_due_t; at <= horizon && step > 0; at += step) due++;
    return int'(due);
  endfunction

  function automatic int vt_fw_debt_early(int ch);
    return vt_fw_due_early(ch) - int'(vt_dev(ch).ref_issued);
  endfunction

  // Wait under traffic until the channel's debt reaches the postponement
  // limit, counted early when early is set
  task automatic vt_fw_wait_debt(int ch, int limit, output bit reached, input int step = 4, input bit early = 1'b0);
    int postpone = int'(vt_cfg.ref0[3:0]);
    reached = 1'b0;
    for (int i = 0; i < limit && !reached; i += step) begin
      vt_cycles(step);
      reached = ((early ? vt_fw_debt_early(ch) : vt_fw_debt(ch)) >= postpone);
    end
  endtask

  // ==========================================================================
  // Switch requested while refresh is postponed to its limit
  // ==========================================================================
  // The refresh deadline check runs throughout. Step 5 of the switch must pay
  // refreshes until the debt plus SWITCH_WIN is within POSTPONE, and no more
  // than that plus the refreshes that fall due meanwhile (section 12.4).
  // Deep traffic and the longest idle time before a pull-in keep the
  // channels busy, so the debt reaches the limit within a few intervals.
  // The block can count a due up to one tick early (section 12.1), so the
  // wait uses the early debt. The lower bound on the refreshes paid takes
  // the nominal debt and the upper bound the early one.
  task automatic vt_test_fsp_ref_postponed();
    int targets[] = '{1, 3, 0, 2};
    int windows[] = '{1, 1, 2, 2};
    int postpone = 4;
    vt_cfg.ctrl = vt_fw_bit(CTRL_REF_EN);
    vt_cfg.ref0 = 32'h0000_FF84;
    vt_fw_depth = 24;
    vt_fw_start(0);
    vt_fw_traffic_start();
    foreach (targets[k]) begin
      int     ch = k % 2;
      int     debt  [2];
      int     early [2];
      int     due   [2];
      int     refs  [2];
      bit     reached;
      int     n = vt_fw_count;
      vt_reg_wr(REG_MAINT_WIN, {8'd0, 8'd1, 8'd1, 8'(windows[k])});
      vt_fw_wait_debt(ch, vt_fw_debt_limit(postpone), reached, 1, 1'b1);
      if (!reached) begin
        vt_fail($sformatf("channel %0d debt stayed at %0d (%0d counted one tick early) under traffic, POSTPONE %0d",
                          ch, vt_fw_debt(ch), vt_fw_debt_early(ch), postpone));
        continue;
      end
      for (int c2 = 0; c2 < 2; c2++) begin
        debt[c2]  = vt_fw_debt(c2);
        early[c2] = vt_fw_debt_early(c2);
        due[c2]   = vt_fw_due_early(c2);
        refs[c2]  = vt_fw_ref_cnt[c2];
      end
      $display("NOTE switch %0d requested at cycle %0d, channel %0d debt %0d, %0d counted one tick early, next nominal due in %0d ps",
               n, vt_cycle, ch, debt[ch], early[ch], vt_dev(ch).next_due_t - longint'($time));
      fork
        vt_fw_switch(targets[k]);
        begin
          while (!(vt_fw_count == n + 1 && vt_fw_freq[n] >= 0)) @(posedge clk);
          for (int c2 = 0; c2 < 2; c2++) begin
            int paid = vt_fw_ref_cnt[c2] - refs[c2];
            int need = debt[c2] + windows[k] - postpone;
            int most = early[c2] + windows[k] - postpone;
            int fell = vt_fw_due_early(c2) - due[c2];
            if (need < 0) need = 0;
            if (most < 0) most = 0;
            $display("RESULT switch %0d channel %0d: debt %0d (%0d early) at the request, SWITCH_WIN %0d, %0d refreshes paid before the frequency change, %0d to %0d needed, %0d fell due meanwhile",
                     n, c2, debt[c2], early[c2], windows[k], paid, need, most, fell);
            if (paid < need || paid > most + fell + 1)
              vt_fail($sformatf("switch %0d channel %0d paid %0d refreshes, %0d to %0d expected (section 12.4)", n, c2,
                                paid, need, most + fell + 1));
          end
        end
      join
      vt_cycles(2000);
    end
    vt_fw_traffic_stop();
    vt_wait_idle(400000, "traffic after the switches");
    vt_fw_summary(targets.size());
    vt_finish();
  endtask

  // ==========================================================================
  // Retraining requested by the PHY during a switch
  // ==========================================================================
  // The request is raised while the switch waits for data in flight. It waits
  // until the switch has finished. With TRAIN_EN set, the retraining of the
  // switch serves it, so each channel retrains once. With limit_channel set,
  // that channel's debt must be at POSTPONE in the cycle the switch is
  // accepted.
  task automatic vt_fw_train_during(int target, bit [1:0] channels, bit train_en, int length, int limit_channel = -1);
    int  n = vt_fw_count;
    int  trains_before [2];
    bit  in_drain [2];
    vt_fw_ctrl[CTRL_TRAIN_EN] = train_en;
    vt_reg_wr(REG_CTRL, vt_fw_ctrl);
    for (int ch = 0; ch < 2; ch++) trains_before[ch] = vt_fw_train_cnt[ch];
    fork
      vt_fw_switch(target);
      begin
        while (vt_fw_count != n + 1) @(posedge clk);
        for (int i = 0; i < 400 && !(g_phy[0].u_phy.data_in_flight() || g_phy[1].u_phy.data_in_flight()); i++)
          @(posedge clk);
        in_drain[0] = g_phy[0].u_phy.data_in_flight() && vt_fw_prea[0] == 0;
        in_drain[1] = g_phy[1].u_phy.data_in_flight() && vt_fw_prea[1] == 0;
        if (channels[0]) g_phy[0].u_phy.request_training(length);
        if (channels[1]) g_phy[1].u_phy.request_training(length);
        $display("RESULT switch %0d: retraining requested on channels %b at cycle %0d, %0d cycles after acceptance, data in flight %0d %0d",
                 n, channels, vt_cycle, vt_cycle - vt_fw_accept[n], in_drain[0], in_drain[1]);
        if (!(in_drain[0] || in_drain[1])) vt_fail($sformatf("switch %0d: the request did not arrive mid-drain", n));
        if (limit_channel >= 0) begin
          int debt = vt_fw_accept_debt[limit_channel][n];
          $display("RESULT switch %0d: accepted at cycle %0d with the debt of channel %0d at %0d, POSTPONE %0d", n,
                   vt_fw_accept[n], limit_channel, debt, vt_cfg.ref0[3:0]);
          if (debt < int'(vt_cfg.ref0[3:0]))
            vt_fail($sformatf("switch %0d: accepted with the debt of channel %0d at %0d, below POSTPONE %0d", n,
                              limit_channel, debt, vt_cfg.ref0[3:0]));
        end
      end
    join
    for (int i = 0; i < 20000; i++) begin
      bit served = 1'b1;
      for (int ch = 0; ch < 2; ch++)
        if ((channels[ch] || train_en) && vt_fw_train_cnt[ch] == trains_before[ch]) served = 1'b0;
      if (served) break;
      @(posedge clk);
    end
    vt_cycles(3000);
    for (int ch = 0; ch < 2; ch++) begin
      int expected = (channels[ch] || train_en) ? 1 : 0;
      $display("RESULT switch %0d channel %0d: TRAIN_EN %0d, PHY request %0d, %0d retraining", n, ch, train_en,
               channels[ch], vt_fw_train_cnt[ch] - trains_before[ch]);
      if (vt_fw_train_cnt[ch] - trains_before[ch] != expected)
        vt_fail($sformatf("switch %0d channel %0d: %0d retrainings, %0d expected (section 4.8)", n, ch,
                          vt_fw_train_cnt[ch] - trains_before[ch], expected));
      if (expected == 1 && vt_fw_train_t[ch] < vt_fw_swap[n])
        vt_fail($sformatf("switch %0d channel %0d: retraining before the swap (section 13.4)", n, ch));
    end
  endtask

  task automatic vt_test_fsp_train_mid_drain();
    vt_cfg.ctrl = vt_fw_bit(CTRL_REF_EN);
    vt_fw_wr_pct = 25;
    vt_fw_depth  = 10;
    vt_fw_start(0);
    vt_fw_traffic_start();
    vt_cycles(1500);
    vt_fw_drain_gate = 1'b1;
    vt_fw_train_during(1, 2'b01, 1'b0, 60);
    vt_fw_train_during(2, 2'b10, 1'b1, 60);
    vt_fw_train_during(0, 2'b11, 1'b0, 90);
    vt_fw_train_during(3, 2'b11, 1'b1, 30);
    vt_fw_drain_gate = 1'b0;
    vt_fw_traffic_stop();
    vt_wait_idle(400000, "traffic after the switches");
    vt_fw_summary(4);
    vt_finish();
  endtask

  // ==========================================================================
  // Retraining requested while refresh is at its postponement limit
  // ==========================================================================
  // Before phy_train_start the channel pays refreshes until the debt plus
  // TRAIN_WIN is within POSTPONE (section 4.8 and 12.4). The window lasts half
  // a refresh interval. A last round requests a switch at the limit as well,
  // and both PHYs request retraining in its drain.
  //
  // In all-bank mode the deadline masks every RD within three cycles of the
  // due tick (section 12.2), and the model counts the due up to a tick after
  // the block does, so at the default read latency the data in flight has
  // returned before the switch can be accepted. Set point 0 therefore runs a
  // long read latency, which keeps the reads issued before the mask in flight
  // when the switch is accepted at the limit.
  task automatic vt_test_fsp_train_ref_limit();
    int postpone = 4;
    int interval;
    vt_ts[0].rdly = 40;
    vt_ts[0].trtw = vt_ts[0].rdly + 4 - vt_ts[0].wdly;
    vt_cfg.ctrl = vt_fw_bit(CTRL_REF_EN);
    vt_cfg.ref0 = 32'h0000_FF84;
    vt_fw_depth = 24;
    vt_fw_start(0);
    interval = int'(vt_ts[0].refiab * vt_ts[0].tick);
    vt_fw_traffic_start();
    for (int k = 0; k < 4; k++) begin
      int ch = k % 2;
      int window = 1 + k / 2;
      int debt;
      int due;
      int refs;
      int trains_before = vt_fw_train_cnt[ch];
      bit reached;
      vt_reg_wr(REG_MAINT_WIN, {8'd0, 8'd1, 8'(window), 8'd1});
      vt_fw_wait_debt(ch, vt_fw_debt_limit(postpone), reached);
      if (!reached) begin
        vt_fail($sformatf("channel %0d debt stayed at %0d under traffic, POSTPONE %0d", ch, vt_fw_debt(ch), postpone));
        continue;
      end
      debt = vt_fw_debt(ch);
      due  = int'(vt_dev(ch).ref_due);
      refs = vt_fw_ref_cnt[ch];
      if (ch == 0) g_phy[0].u_phy.request_training(interval / 2);
      else g_phy[1].u_phy.request_training(interval / 2);
      for (int i = 0; i < 20000 && vt_fw_train_cnt[ch] == trains_before; i++) @(posedge clk);
      if (vt_fw_train_cnt[ch] == trains_before) begin
        vt_fail($sformatf("channel %0d: the retraining request was not served", ch));
        continue;
      end
      begin
        int paid = vt_fw_ref_at_train[ch] - refs;
        int need = debt + window - postpone;
        int fell = int'(vt_dev(ch).ref_due) - due;
        if (need < 0) need = 0;
        $display("RESULT retraining %0d channel %0d: debt %0d at the request, TRAIN_WIN %0d, %0d refreshes paid before phy_train_start, %0d needed, %0d fell due meanwhile",
                 k, ch, debt, window, paid, need, fell);
        if (paid < need || paid > need + fell + 1)
          vt_fail($sformatf("channel %0d paid %0d refreshes before retraining, %0d to %0d expected", ch, paid, need,
                            need + fell + 1));
      end
      vt_cycles(interval);
    end

    // Switch at the limit with retraining requested on both channels
    begin
      bit reached;
      vt_reg_wr(REG_MAINT_WIN, 32'h0001_0101);
      vt_fw_wait_debt(0, vt_fw_debt_limit(postpone), reached, 1);
      if (!reached) vt_fail("channel 0 never reached the postponement limit before the switch");
      vt_fw_train_during(2, 2'b11, 1'b0, interval / 4, 0);
    end
    vt_fw_traffic_stop();
    vt_wait_idle(400000, "traffic after retraining");
    vt_fw_summary(1);
    vt_finish();
  endtask

  // ==========================================================================
  // Urgent display read pending at self-refresh entry
  // ==========================================================================
  // PWR1 allows the self-refresh wake latency at urgency levels 2 and 3 with
  // the least margin. Each round waits for the PDX that comes before SRE and
  // then reads one chunk on port 2 with urgency on. The latency charged to
  // that read, from its AR handshake to the channel's first command after
  // SRX, must be within max(tSR+4, 10) + tXSR (section 15.1).
  function automatic int vt_sr_wake_bound(mdc_timing_set s);
    int exit_by = int'(s.tsr) + 4;
    if (exit_by < 10) exit_by = 10;
    return exit_by + int'(s.txsr);
  endfunction

  task automatic vt_test_sr_urgent_display();
    mdc_timing_set s = vt_ts[0];
    int            wake = int'(s.tsr + s.txsr);
    int            bound = vt_sr_wake_bound(s);
    int            lat = (wake + 15) / 16;
    int            pending_at_sre = 0;
    int            charged_rounds = 0;
    int            worst = 0;
    mdc_addr_map   map;
    vt_cfg.ctrl = vt_fw_bit(CTRL_REF_EN);
    vt_fw_start(vt_fw_bit(CTRL_PD_EN) | vt_fw_bit(CTRL_SR_EN), VT_FW_CAL_OFF, VT_FW_CAL_OFF);
    vt_reg_wr(REG_PWR1, {8'(lat), 8'(lat), 8'hFF, 8'hFF});
    map = get_ref().map;
    $display("NOTE self-refresh wake latency %0d cycles, LAT_U2 and LAT_U3 %0d (%0d cycles)", wake, lat, 16 * lat);
    for (int ch = 0; ch < 2; ch++)
      for (int i = 0; i < 8; i++) void'(get_agent(0).write(6'(i), 32'(map.encode(ch, 4'(i), 16'(40), 6'(i))), 1));
    vt_wait_idle(100000, "preload");
    for (int k = 0; k < 12; k++) begin
      int         ch = k % 2;
      int         level = 2 + (k / 2) % 2;
      int         pdx;
      longint     sre_before;
      longint     accept;
      longint     first;
      int         charged;
      bit         entered;
      mdc_axi_txn r;
      mdc_axi_txn w;

      // Wake the channel, then wait for the PDX that leads to SRE
      axi2_urgency = 2'd0;
      w = get_agent(0).read(6'(20 + k), 32'(map.encode(ch, 4'(8 + k % 8), 16'(41), 6'(k))), 1);
      vt_wait_txn(w, 20000);
      vt_cycles(2);
      pdx        = vt_fw_pdx_cnt[ch];
      sre_before = vt_fw_sre_t[ch];
      axi2_urgency = 2'(level);
      for (int i = 0; i < 20000 && vt_fw_pdx_cnt[ch] == pdx; i++) @(posedge clk);
      if (vt_fw_pdx_cnt[ch] == pdx) begin
        vt_fail($sformatf("round %0d: channel %0d never left power-down towards self-refresh", k, ch));
        continue;
      end
      vt_cycles(k % 6);
      r = get_agent(2).read(6'(k), 32'(map.encode(ch, 4'(k % 8), 16'(40), 6'(k % 8))), 1);
      vt_wait_txn(r, 20000);
      accept  = r.t_addr;
      entered = vt_fw_sre_t[ch] != sre_before;
      first   = entered ? vt_fw_first_after(ch, vt_fw_srx_t[ch]) : vt_fw_first_after(ch, accept);
      charged = int'(first - accept);
      if (entered && vt_fw_sre_t[ch] >= accept) pending_at_sre++;
      if (entered) charged_rounds++;
      if (charged > worst) worst = charged;
      $display("RESULT round %0d channel %0d urgency %0d: AR at %0d, %s, first command %0d, wake latency charged %0d, bound %0d, read latency %0d",
               k, ch, level, accept, entered ? $sformatf("SRE at %0d SRX at %0d", vt_fw_sre_t[ch], vt_fw_srx_t[ch]) :
               "no self-refresh", first, charged, bound, r.t_resp - r.t_addr);
      if (entered && (first < 0 || charged > bound))
        vt_fail($sformatf("round %0d: wake latency %0d charged to an urgent read, bound %0d (section 15.1)", k, charged,
                          bound));
      vt_wait_idle(100000, "urgent read");
    end
    axi2_urgency = 2'd0;
    $display("RESULT sr_urgent_display: %0d of 12 rounds entered self-refresh after the urgent read was accepted, worst charge %0d, bound %0d",
             pending_at_sre, worst, bound);
    // The wake latency is checked only in rounds that passed through
    // self-refresh, so a run without one has checked nothing.
    if (charged_rounds == 0) vt_fail("no round entered self-refresh, so no wake latency was checked");
    vt_finish();
  endtask

  // First command of a channel after a cycle, from the short log
  function automatic longint vt_fw_first_after(int ch, longint c);
    foreach (vt_fw_log_t[ch][i]) if (vt_fw_log_t[ch][i] > c) return vt_fw_log_t[ch][i];
    return -1;
  endfunction

  // ==========================================================================
  // Per-bank refresh inside four-activate windows
  // ==========================================================================
  // Closed pages make every access an ACT. The device model counts REFPB as
  // an ACT for tFAW and tRRD only with REFPB_FAW set.
  task automatic vt_test_refpb_faw(bit faw);
    int total;
    vt_cfg.ctrl   = vt_fw_bit(CTRL_REF_EN) | vt_fw_bit(CTRL_REF_PB) | (faw ? vt_fw_bit(CTRL_REFPB_FAW) : 32'd0);
    vt_cfg.sched1 = 32'h0000_0201;
    vt_fw_span    = 4 * 1024 * 1024;
    vt_fw_wr_pct  = 30;
    vt_fw_depth   = 10;
    vt_fw_start(0);
    vt_fw_traffic_start();
    vt_cycles(30000);
    vt_fw_traffic_stop();
    vt_wait_idle(400000, "ACT-heavy traffic");
    total = vt_fw_interleaved[0] + vt_fw_interleaved[1];
    for (int ch = 0; ch < 2; ch++) begin
      $display("RESULT %s channel %0d: %0d REFPB, %0d inside a four-activate window, %0d commands on their first legal cycle of %0d",
               vt_name, ch, vt_fw_refpb_cnt[ch], vt_fw_interleaved[ch], vt_dev(ch).on_first, vt_dev(ch).commands);
      vt_dev(ch).print_status();
    end
    if (total < 10) vt_fail($sformatf("only %0d REFPB fell inside a four-activate window", total));
    vt_finish();
  endtask

  // ==========================================================================
  // Switch to a set whose shadow was rewritten but not committed
  // ==========================================================================
  function automatic mdc_timing_set vt_fw_altered(int sp);
    mdc_timing_set a = vt_ts[sp].copy();
    a.trcd = (a.trcd > 2) ? a.trcd - 1 : a.trcd + 1;
    a.tfc  = (a.tfc > 4) ? a.tfc - 2 : a.tfc + 2;
    for (int i = 0; i < TSET_MR_ENTRIES; i++) a.mr_op[i] ^= 8'h80;
    a.pack();
    return a;
  endfunction

  task automatic vt_fw_write_shadow(int sp, mdc_timing_set s);
    s.pack();
    for (int w = 0; w < TSET_WORDS; w++)
      vt_reg_wr(REG_TSET_SHADOW + REG_TSET_STRIDE * 12'(sp) + 12'(4 * w), s.words[w]);
  endtask

  task automatic vt_fw_check_window(int sp, bit commit, mdc_timing_set s, string what);
    bit [31:0] value;
    int        bad = 0;
    s.pack();
    for (int w = 0; w < TSET_WORDS; w++) begin
      vt_reg_rd((commit ? REG_TSET_COMMIT : REG_TSET_SHADOW) + REG_TSET_STRIDE * 12'(sp) + 12'(4 * w), value);
      if (value != ((w == TS_RSVD_WORD) ? 32'h0 : s.words[w])) bad++;
    end
    if (bad != 0) vt_fail($sformatf("%s: %0d words of the %s copy of set %0d differ", what, bad,
                                    commit ? "committed" : "shadow", sp));
  endtask

  task automatic vt_test_fsp_uncommitted();
    mdc_timing_set alt [MDC_NUM_FSP];
    vt_cfg.ctrl = vt_fw_bit(CTRL_REF_EN);
    vt_fw_start(0);
    for (int sp = 1; sp < MDC_NUM_FSP; sp++) alt[sp] = vt_fw_altered(sp);
    vt_fw_traffic_start();
    vt_cycles(1000);

    // Set 2 rewritten, switch before its commit
    vt_fw_write_shadow(2, alt[2]);
    vt_fw_check_window(2, 1'b0, alt[2], "set 2 rewritten");
    vt_fw_check_window(2, 1'b1, vt_ts[2], "set 2 rewritten");
    vt_fw_switch(2);

    // Commit of the active set: the committed copy changes, the active copy not
    vt_reg_wr(REG_COMMIT, 32'h4);
    vt_fw_check_window(2, 1'b1, alt[2], "set 2 committed while active");
    vt_fw_commit[2] = alt[2];
    vt_cycles(1500);
    vt_fw_switch(1);
    for (int ch = 0; ch < 2; ch++) vt_dev(ch).set_tset(2, alt[2]);
    vt_cycles(1500);

    // Set 3 rewritten and never committed
    vt_fw_write_shadow(3, alt[3]);
    vt_fw_switch(3);
    vt_cycles(1500);

    // Set 1 rewritten, committed while the switch to it runs: held
    vt_fw_write_shadow(1, alt[1]);
    vt_fw_mid_commit = 4'h2;
    vt_fw_switch(1);
    vt_fw_mid_commit = 4'h0;
    vt_fw_check_window(1, 1'b1, alt[1], "set 1 after the held commit");
    vt_fw_commit[1] = alt[1];
    vt_cycles(1500);

    // Set 2 with the commit written later, then set 1 with the held commit
    vt_fw_switch(2);
    for (int ch = 0; ch < 2; ch++) vt_dev(ch).set_tset(1, alt[1]);
    vt_cycles(1500);
    vt_fw_switch(1);
    vt_cycles(1500);

    // Set 3 still switches with its old values
    vt_fw_switch(3);
    vt_fw_check_window(3, 1'b0, alt[3], "set 3 never committed");
    vt_fw_check_window(3, 1'b1, vt_ts[3], "set 3 never committed");
    vt_cycles(1000);
    vt_fw_traffic_stop();
    vt_wait_idle(400000, "traffic after the switches");
    vt_fw_summary(7);
    vt_finish();
  endtask

  // ==========================================================================
  // Constraints carried across a swap, checked by the device model alone
  // ==========================================================================
  // A command pair that straddles a swap keeps the earlier command's set and
  // clock period (section 13.1). Pairs a cycle short of that are reported,
  // and the same pairs measured in the new set's terms are not.
  task automatic vt_test_fsp_model_carry();
    mdc_dev_model  m = new("carry");
    mdc_timing_set fast = mdc_timing_set::lpddr5_like(1667, 0);
    mdc_timing_set slow = mdc_timing_set::lpddr5_like(10000, 3);
    int            found;
    m.fatal_on_violation = 1'b0;
    m.set_tset(0, fast);
    m.set_tset(3, slow);
    m.set_active(0);
    // ACT at 0 under the fast set, then the set and clock change
    void'(m.command(MDC_OP_ACT, 4'd1, 16'd5, 6'd0, 1'b0, 8'd0, 8'd0, 0, 1667, 0));
    m.set_active(3);
    m.mark_swap(1667);
    // PRE one fast cycle short of tRAS of the fast set, at slow cycles
    void'(m.command(MDC_OP_PRE, 4'd1, 16'd0, 6'd0, 1'b0, 8'd0, 8'd0, (longint'(fast.tras) - 1) * 1667, 10000, 10));
    found = m.count("tRAS");
    $display("RESULT fsp_model_carry: PRE %0d ps after ACT, fast tRAS %0d ps: tRAS reported %0d times", (fast.tras - 1) *
             1667, fast.tras * 1667, found);
    if (found != 1) vt_fail("the device model missed a tRAS carried across the swap");
    if (m.count("tFC") != 1) vt_fail("the device model missed tFC after the swap");

    // The same pair at exactly the fast tRAS, which is shorter than the slow
    // set's tRAS in time
    m = new("carry_exact");
    m.fatal_on_violation = 1'b0;
    m.set_tset(0, fast);
    m.set_tset(3, slow);
    m.set_active(0);
    void'(m.command(MDC_OP_ACT, 4'd1, 16'd5, 6'd0, 1'b0, 8'd0, 8'd0, 0, 1667, 0));
    m.set_active(3);
    void'(m.command(MDC_OP_PRE, 4'd1, 16'd0, 6'd0, 1'b0, 8'd0, 8'd0, longint'(fast.tras) * 1667, 10000, 10));
    $display("RESULT fsp_model_carry: PRE at the fast tRAS (%0d ps, slow tRAS %0d ps): tRAS reported %0d times",
             fast.tras * 1667, slow.tras * 10000, m.count("tRAS"));
    if (m.count("tRAS") != 0) vt_fail("the device model applied the new set to a pair started under the old one");
    vt_finish();
  endtask

  // ==========================================================================
  // Switch while the channels owe different headroom
  // ==========================================================================
  // Per-bank refresh, with traffic on one channel only, so that its debt
  // reaches POSTPONE while the other channel idles and pulls refreshes in.
  // The busy channel then pays its headroom one REFPB per tpbR2pbR, and no
  // switch PREA may go out on either channel until both have restored their
  // headroom (sections 12.4 and 13.1). At each switch PREA the debt of both
  // channels is taken from the device models, with dues counted at the end
  // of their tick, so a due the block counts early cannot fail the check.
  // No refresh may go out on a channel between its PREA and the frequency
  // change. The device models check every bank deadline throughout.
  //
  // The busy channel's traffic keeps one row open in every bank and work
  // queued for every pair, so no refresh is requested before its deadline
  // (section 12.2) and the debt climbs one per interval to POSTPONE. Random
  // rows would let a pair be refreshed early whenever its banks were closed
  // or its work had drained, and the debt could then stay below POSTPONE for
  // many intervals.
  bit     vt_hr_on;
  int     vt_hr_win;
  int     vt_hr_prea     [2];
  int     vt_hr_checked;
  int     vt_hr_worst    [2];

  function automatic int vt_hr_debt(int ch);
    return int'(vt_dev(ch).ref_due - vt_dev(ch).ref_issued);
  endfunction

  function automatic bit vt_hr_is_ref(int ch);
    return phy_cmd_valid[ch] && (phy_cmd_op[5*ch+:5] == MDC_OP_REFPB || phy_cmd_op[5*ch+:5] == MDC_OP_REFAB);
  endfunction

  function automatic void vt_hr_sample();
    int postpone = int'(vt_cfg.ref0[3:0]);
    int pullin = int'(vt_cfg.ref0[7:4]);
    if (vt_fw_pre_sw < 0) begin
      vt_hr_prea = '{0, 0};
      return;
    end
    for (int ch = 0; ch < 2; ch++) begin
      if (!phy_cmd_valid[ch]) continue;
      if (vt_hr_prea[ch] > 0 && vt_hr_is_ref(ch))
        vt_fail($sformatf("switch %0d channel %0d: %s at cycle %0d after the switch PREA (section 12.4)", vt_fw_pre_sw,
                          ch, mdc_dev_model::op_name(phy_cmd_op[5*ch+:5]), vt_cycle));
      if (phy_cmd_op[5*ch+:5] == MDC_OP_PREA && vt_hr_prea[ch]++ == 0) begin
        vt_hr_checked++;
        for (int other = 0; other < 2; other++) begin
          // A refresh of the other channel in the cycle of this PREA counts as paid.
          int debt = vt_hr_debt(other) - ((other != ch && vt_hr_is_ref(other)) ? 1 : 0);
          $display("RESULT switch %0d: PREA of channel %0d at cycle %0d, channel %0d debt %0d, SWITCH_WIN %0d, POSTPONE %0d",
                   vt_fw_pre_sw, ch, vt_cycle, other, debt, vt_hr_win, postpone);
          if (debt + vt_hr_win > vt_hr_worst[other]) vt_hr_worst[other] = debt + vt_hr_win;
          if (debt + vt_hr_win > postpone && debt > -pullin)
            vt_fail($sformatf("switch %0d: PREA of channel %0d at cycle %0d while channel %0d owes %0d refreshes, so its headroom for SWITCH_WIN %0d is not restored (sections 12.4 and 13.1)",
                              vt_fw_pre_sw, ch, vt_cycle, other, debt, vt_hr_win));
        end
      end
    end
  endfunction

  always @(negedge clk) if (rst_n && vt_hr_on) vt_hr_sample();

  // Single-chunk reads and writes to every bank of one channel in turn, each
  // bank to its own row
  bit        vt_hr_traffic_on;
  int        vt_hr_busy;
  int        vt_hr_bank;
  bit [15:0] vt_hr_row [16];

  task automatic vt_hr_traffic(int p);
    mdc_addr_map map = get_ref().map;
    int          len = (32 / PORT_BYTES[p]) - 1;
    while (vt_hr_traffic_on) begin
      if (get_agent(p).outstanding() < 12) begin
        bit [3:0]  bank;
        bit [31:0] addr;
        bank       = 4'(vt_hr_bank);
        vt_hr_bank = (vt_hr_bank + 1) % 16;
        addr       = 32'(map.encode(vt_hr_busy, bank, vt_hr_row[bank], 6'($urandom_range(63))));
        if (pct_hit(30)) void'(get_agent(p).write(6'($urandom_range(7)), addr, len));
        else void'(get_agent(p).read(6'($urandom_range(7)), addr, len));
      end
      vt_cycles(2);
    end
  endtask

  task automatic vt_test_fsp_ref_headroom();
    int targets[] = '{1, 0, 2, 0};
    int postpone = 4;
    int pullin = 8;
    mdc_timing_set s = vt_ts[0];
    vt_cfg.ctrl = vt_fw_bit(CTRL_REF_EN) | vt_fw_bit(CTRL_REF_PB);
    vt_cfg.ref0 = {16'd0, 8'd255, 4'(pullin), 4'(postpone)};
    vt_hr_win = 4;
    vt_fw_start(0);
    vt_reg_wr(REG_MAINT_WIN, {8'd0, 8'd1, 8'd1, 8'(vt_hr_win)});
    vt_hr_checked = 0;
    vt_hr_worst   = '{-100, -100};
    vt_hr_bank    = 0;
    foreach (vt_hr_row[b]) vt_hr_row[b] = 16'($urandom_range(4000, 100));
    vt_hr_on      = 1'b1;
    foreach (targets[k]) begin
      int  busy = k % 2;
      int  idle = 1 - busy;
      int  limit = 4 * (postpone + 1) * int'(vt_ts[vt_fw_active].refipb) *
                   ((vt_ts[vt_fw_active].tick == 0) ? 1 : int'(vt_ts[vt_fw_active].tick));
      bit  reached = 1'b0;
      vt_hr_busy       = busy;
      vt_hr_traffic_on = 1'b1;
      fork
        vt_hr_traffic(0);
        vt_hr_traffic(1);
        vt_hr_traffic(2);
      join_none
      for (int i = 0; i < limit && !reached; i++) begin
        vt_cycles(1);
        reached = vt_fw_debt_early(busy) >= postpone && vt_hr_debt(idle) + vt_hr_win <= postpone;
      end
      if (!reached) begin
        vt_fail($sformatf("round %0d: channel %0d debt %0d and channel %0d debt %0d after %0d cycles, POSTPONE %0d", k,
                          busy, vt_hr_debt(busy), idle, vt_hr_debt(idle), limit, postpone));
        vt_hr_traffic_on = 1'b0;
        break;
      end
      $display("NOTE round %0d: switch to %0d requested at cycle %0d, channel %0d debt %0d (%0d counted one tick early), channel %0d debt %0d",
               k, targets[k], vt_cycle, busy, vt_hr_debt(busy), vt_fw_debt_early(busy), idle, vt_hr_debt(idle));
      vt_fw_switch(targets[k]);
      vt_hr_traffic_on = 1'b0;
      vt_wait_idle(400000, "traffic after the switch");
      vt_cycles(int'(s.tick) * 40);
    end
    vt_hr_on = 1'b0;
    $display("RESULT fsp_ref_headroom: %0d switch PREAs checked, largest debt plus SWITCH_WIN at a PREA %0d and %0d, POSTPONE %0d",
             vt_hr_checked, vt_hr_worst[0], vt_hr_worst[1], postpone);
    if (vt_hr_checked != 2 * targets.size())
      vt_fail($sformatf("%0d switch PREAs seen for %0d switches", vt_hr_checked, targets.size()));
    vt_fw_summary(targets.size());
    vt_finish();
  endtask

  // ==========================================================================
  // Test list
  // ==========================================================================
  `VT_TEST("fsp_switch",        300000, vt_test_fsp_switch())
  `VT_TEST("fsp_all_pairs",     1200000, vt_test_fsp_all_pairs())
  `VT_TEST("fsp_back_to_back",  600000, vt_test_fsp_back_to_back())
  `VT_TEST("fsp_ref_postponed", 600000, vt_test_fsp_ref_postponed())
  `VT_TEST("fsp_train_mid_drain", 1000000, vt_test_fsp_train_mid_drain())
  `VT_TEST("fsp_train_ref_limit", 600000, vt_test_fsp_train_ref_limit())
  `VT_TEST("sr_urgent_display", 600000, vt_test_sr_urgent_display())
  `VT_TEST("refpb_faw_on",      500000, vt_test_refpb_faw(1'b1))
  `VT_TEST("refpb_faw_off",     500000, vt_test_refpb_faw(1'b0))
  `VT_TEST("fsp_uncommitted",   600000, vt_test_fsp_uncommitted())
  `VT_TEST("fsp_model_carry",   600000, vt_test_fsp_model_carry())
  `VT_TEST("fsp_ref_headroom",  600000, vt_test_fsp_ref_headroom())
