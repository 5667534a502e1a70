// ============================================================================
// mdc_tests_perf.svh : throughput and back-to-back tests
// ============================================================================

  // ==========================================================================
  // Loss accounting on the data bus
  // ==========================================================================
  // Every cycle of a channel's data bus in a window is data or an idle cycle
  // with one reason. An idle cycle is charged to the next column command C
  // whose data would start at or after it: the slot cycle v at which C would
  // have had to go to fill the cycle is looked up against C's first legal
  // cycle and binding rule from the device model, and a read whose burst
  // came later inside its window is charged to the read return offset. A
  // column bound by tRCD is followed back one step to its ACT. Where C (or
  // its ACT) was legal at v, the reason is the state of the channel at v:
  // the slot, a refresh at its deadline, C's entry not yet inserted (charged
  // to the arbiter, the hazard tracker or the port side, whichever held C's
  // chunk at v), or else C was legal and queued but not picked.
  localparam int VT_LOSS_DATA       = 0;
  localparam int VT_LOSS_RD_WR      = 1;
  localparam int VT_LOSS_WR_RD      = 2;
  localparam int VT_LOSS_ROW        = 3;
  localparam int VT_LOSS_SLOT       = 4;
  localparam int VT_LOSS_NOT_PICKED = 5;
  localparam int VT_LOSS_PORT       = 6;
  localparam int VT_LOSS_HAZARD     = 7;
  localparam int VT_LOSS_ARBITER    = 8;
  localparam int VT_LOSS_REFRESH    = 9;
  localparam int VT_LOSS_COLUMN     = 10;
  localparam int VT_LOSS_OFFSET     = 11;
  localparam int VT_LOSS_OTHER      = 12;
  localparam int VT_LOSS_CLASSES    = 13;

  function automatic string vt_loss_name(int k);
    case (k)
      VT_LOSS_DATA:       return "data";
      VT_LOSS_RD_WR:      return "rd-to-wr turnaround";
      VT_LOSS_WR_RD:      return "wr-to-rd turnaround";
      VT_LOSS_ROW:        return "row timing";
      VT_LOSS_SLOT:       return "slot taken";
      VT_LOSS_NOT_PICKED: return "legal head not picked";
      VT_LOSS_PORT:       return "queue short, port side";
      VT_LOSS_HAZARD:     return "queue short, hazard tracker";
      VT_LOSS_ARBITER:    return "queue short, arbiter";
      VT_LOSS_REFRESH:    return "refresh";
      VT_LOSS_COLUMN:     return "column spacing";
      VT_LOSS_OFFSET:     return "read return offset";
      default:            return "other";
    endcase
  endfunction

  typedef struct {
    bit       busy;
    bit       slot;
    bit       slot_ref;
    bit       ref_force;
    bit [3:0] hz_rd;
    bit [3:0] hz_wr;
    bit [3:0] fe_rd;
    bit [3:0] fe_wr;
    bit [3:0] mreq;
    int       count;
  } vt_cyc_t;

  typedef struct {
    longint   at;
    bit [4:0] op;
    bit [3:0] bank;
    bit [1:0] port;
    bit       maint;
    bit [1:0] mreq;
    longint   first;
    string    rule;
    longint   ins;
  } vt_cmd_t;

  typedef struct {
    bit        write;
    bit [3:0]  bank;
    bit [15:0] row;
    bit [5:0]  col;
    longint    at;
  } vt_ins_t;

  bit         vt_recording;
  longint     vt_rec_base;
  vt_cyc_t    vt_rec      [2][$];
  vt_cmd_t    vt_cmdr     [2][$];
  vt_ins_t    vt_ins      [2][$];
  int         vt_rec_pend [2];
  mdc_dev_cmd vt_rec_last [2];

  `define VT_CHAN_PROBE(C) \
    begin \
      r.count     = int'(u_dut.g_ch[C].u_chan.txq_count); \
      r.ref_force = u_dut.g_ch[C].u_chan.mreq_valid[MDC_MREQ_REFRESH] & \
                    u_dut.g_ch[C].u_chan.mreq_force[MDC_MREQ_REFRESH]; \
      r.slot_ref  = u_dut.g_ch[C].u_chan.slot_maint & \
                    (u_dut.g_ch[C].u_chan.slot_mreq == 2'(MDC_MREQ_REFRESH)); \
      r.hz_rd     = u_dut.g_ch[C].u_qos_arb.hz_rd_valid; \
      r.hz_wr     = u_dut.g_ch[C].u_qos_arb.hz_wr_valid; \
      r.fe_rd     = u_dut.g_ch[C].u_hazard.fe_rd_valid; \
      r.fe_wr     = u_dut.g_ch[C].u_hazard.fe_wr_valid; \
      r.mreq      = u_dut.g_ch[C].u_chan.mreq_valid; \
      port        = u_dut.g_ch[C].u_chan.slot_port; \
      maint       = u_dut.g_ch[C].u_chan.slot_maint; \
      mreq        = u_dut.g_ch[C].u_chan.slot_mreq; \
      ins.write   = u_dut.g_ch[C].u_chan.ins_write; \
      ins.bank    = u_dut.g_ch[C].u_chan.ins_bank; \
      ins.row     = u_dut.g_ch[C].u_chan.ins_row; \
      ins.col     = u_dut.g_ch[C].u_chan.ins_col; \
      ins_valid   = u_dut.g_ch[C].u_chan.ins_valid; \
    end

  task automatic vt_record_start();
    for (int ch = 0; ch < 2; ch++) begin
      vt_rec[ch].delete();
      vt_cmdr[ch].delete();
      vt_ins[ch].delete();
      vt_rec_pend[ch] = -1;
      vt_rec_last[ch] = vt_dev(ch).last_cmd;
    end
    @(posedge clk);
    vt_recording = 1'b1;
    vt_rec_base  = vt_cycle;
  endtask

  // Sampled between edges, so the slot command of this cycle and the device
  // result of the previous one are both settled.
  function automatic void vt_record(int ch);
    mdc_dev_model d = vt_dev(ch);
    vt_cyc_t      r;
    vt_ins_t      ins;
    bit           ins_valid;
    bit [1:0]     port;
    bit           maint;
    bit [1:0]     mreq;
    longint       at = longint'(vt_rec[ch].size());
    if (ch == 0) `VT_CHAN_PROBE(0)
    else `VT_CHAN_PROBE(1)
    r.busy = phy_rd_valid[ch] | phy_wr_valid[ch];
    r.slot = phy_cmd_valid[ch];
    if (r.slot && (phy_cmd_op[5*ch+:5] == MDC_OP_REFAB || phy_cmd_op[5*ch+:5] == MDC_OP_REFPB)) r.slot_ref = 1'b1;

    // Device result of the slot command of the previous cycle
    if (vt_rec_pend[ch] >= 0 && d.last_cmd != vt_rec_last[ch]) begin
      vt_cmd_t c = vt_cmdr[ch][vt_rec_pend[ch]];
      if (d.last_cmd.op != c.op) vt_fail($sformatf("loss record ch%0d: slot %s, device %s", ch,
                                                   mdc_dev_model::op_name(c.op), mdc_dev_model::op_name(d.last_cmd.op)));
      c.first = c.at + (d.last_first_cyc - d.last_cmd.cyc);
      c.rule  = d.last_rule;
      if (mdc_dev_model::is_col(c.op))
        foreach (vt_ins[ch][i])
          if (vt_ins[ch][i].write == mdc_dev_model::is_wr(c.op) && vt_ins[ch][i].bank == c.bank &&
              vt_ins[ch][i].row == d.bank_row[c.bank] && vt_ins[ch][i].col == d.last_cmd.col) begin
            c.ins = vt_ins[ch][i].at;
            vt_ins[ch].delete(i);
            break;
          end
      vt_cmdr[ch][vt_rec_pend[ch]] = c;
      vt_rec_pend[ch] = -1;
    end
    vt_rec_last[ch] = d.last_cmd;

    if (r.slot) begin
      vt_cmd_t c;
      c.at    = at;
      c.op    = phy_cmd_op[5*ch+:5];
      c.bank  = phy_cmd_bank[4*ch+:4];
      c.port  = port;
      c.maint = maint;
      c.mreq  = mreq;
      c.first = at;
      c.rule  = "none";
      c.ins   = -1;
      vt_cmdr[ch].push_back(c);
      vt_rec_pend[ch] = vt_cmdr[ch].size() - 1;
    end
    if (ins_valid) begin
      ins.at = at;
      vt_ins[ch].push_back(ins);
    end
    vt_rec[ch].push_back(r);
  endfunction

  always @(negedge clk) if (vt_recording) for (int ch = 0; ch < 2; ch++) vt_record(ch);

  function automatic int vt_rule_class(string rule);
    string row_rules[] = '{"tRCD", "own ACT", "tRAS", "tRC", "tRRD", "tFAW", "tRPpb", "tRPab", "own PRE", "own PREA",
                           "tPPD", "tRTP", "tWTP", "tRDA_ACT", "tWRA_ACT", "own auto-precharge"};
    string ref_rules[] = '{"tRFCab", "tRFCpb", "tpbR2pbR", "tpbR2act"};
    string col_rules[] = '{"tCCD_L", "tCCD_S", "tCCDMW", "read spacing", "CA occupancy"};
    if (rule == "tRTW") return VT_LOSS_RD_WR;
    if (rule == "tWTR_L" || rule == "tWTR_S") return VT_LOSS_WR_RD;
    foreach (row_rules[i]) if (rule == row_rules[i]) return VT_LOSS_ROW;
    foreach (ref_rules[i]) if (rule == ref_rules[i]) return VT_LOSS_REFRESH;
    foreach (col_rules[i]) if (rule == col_rules[i]) return VT_LOSS_COLUMN;
    return VT_LOSS_OTHER;
  endfunction

  // Reason a command that was legal at v, for the chunk of column command c,
  // did not go out at v
  function automatic int vt_state_class(int ch, longint v, vt_cmd_t c);
    vt_cyc_t r;
    bit      write = mdc_dev_model::is_wr(c.op);
    if (v < 0 || v >= longint'(vt_rec[ch].size())) return VT_LOSS_OTHER;
    r = vt_rec[ch][v];
    if (r.slot) return r.slot_ref ? VT_LOSS_REFRESH : VT_LOSS_SLOT;
    if (r.ref_force) return VT_LOSS_REFRESH;
    if (c.ins > v) begin
      if (write ? r.hz_wr[c.port] : r.hz_rd[c.port]) return VT_LOSS_ARBITER;
      if (write ? r.fe_wr[c.port] : r.fe_rd[c.port]) return VT_LOSS_HAZARD;
      return VT_LOSS_PORT;
    end
    return VT_LOSS_NOT_PICKED;
  endfunction

  function automatic int vt_idle_class(int ch, longint t, ref int low);
    mdc_timing_set s = vt_ts[0];
    longint        rd_lat = longint'(s.rdly);
    longint        wr_lat = longint'(s.wdly);
    longint        min_lat = (rd_lat < wr_lat) ? rd_lat : wr_lat;
    longint        max_lat = (rd_lat > wr_lat) ? rd_lat : wr_lat;
    int            best = -1;
    longint        best_start = 64'h7FFF_FFFF_FFFF_FFFF;
    vt_cmd_t       c;
    longint        v;
    int            k;

    // Next column command whose data would start at or after t
    while (low < vt_cmdr[ch].size() && vt_cmdr[ch][low].at + max_lat + 2 < t) low++;
    for (int i = low; i < vt_cmdr[ch].size(); i++) begin
      longint start;
      if (vt_cmdr[ch][i].at + min_lat > best_start) break;
      if (!mdc_dev_model::is_col(vt_cmdr[ch][i].op)) continue;
      start = vt_cmdr[ch][i].at + (mdc_dev_model::is_wr(vt_cmdr[ch][i].op) ? wr_lat : rd_lat);
      if (start >= t && start < best_start) begin
        best       = i;
        best_start = start;
      end
    end
    if (best < 0) return VT_LOSS_OTHER;
    c = vt_cmdr[ch][best];
    v = t - (best_start - c.at);

    // The PHY returned the burst later inside its read window
    if (v >= c.at) return VT_LOSS_OFFSET;
    if (v >= c.first) return vt_state_class(ch, v, c);
    k = vt_rule_class(c.rule);
    if (c.rule != "tRCD" && c.rule != "own ACT") return k;

    // Bound by its own ACT: why the ACT was not earlier
    for (int i = best - 1; i >= 0; i--)
      if (vt_cmdr[ch][i].op == MDC_OP_ACT && vt_cmdr[ch][i].bank == c.bank) begin
        vt_cmd_t a = vt_cmdr[ch][i];
        longint  va = v - (c.first - a.at);
        if (va < a.first) return vt_rule_class(a.rule);
        return vt_state_class(ch, va, c);
      end
    return k;
  endfunction

  // Classify cycles [t0, t1) of the recording of one channel
  function automatic void vt_loss_report(string name, int ch, longint t0, longint t1);
    int    n[VT_LOSS_CLASSES];
    int    low = 0;
    int    total = 0;
    string line;
    foreach (n[k]) n[k] = 0;
    for (longint t = t0; t < t1; t++) begin
      if (vt_rec[ch][t].busy) n[VT_LOSS_DATA]++;
      else n[vt_idle_class(ch, t, low)]++;
    end
    foreach (n[k]) total += n[k];
    if (longint'(total) != t1 - t0)
      vt_fail($sformatf("loss classes of %s ch%0d sum to %0d, window %0d", name, ch, total, t1 - t0));
    line = $sformatf("RESULT loss %s ch%0d: %0d cycles", name, ch, t1 - t0);
    foreach (n[k])
      if (n[k] != 0) line = {line, $sformatf(", %s %0d (%0.1f%%)", vt_loss_name(k), n[k], 100.0 * n[k] / real'(t1 - t0))};
    $display("%s", line);
  endfunction

  // Data-bus window of a channel: its first to its last data cycle
  function automatic void vt_loss_span(string name, int ch);
    longint first = -1;
    longint last = -1;
    foreach (vt_rec[ch][t])
      if (vt_rec[ch][t].busy) begin
        if (first < 0) first = longint'(t);
        last = longint'(t);
      end
    if (first >= 0) vt_loss_report(name, ch, first, last + 1);
  endfunction

  // ==========================================================================
  // Throughput measurements
  // ==========================================================================
  // Bank groups rotate with every chunk: bank bits 2 and 3 come from D[1:0].
  localparam bit [31:0] VT_PERF_AMAP1 = 32'h0100_0302;

  // Per-bank refresh at the nominal rate of the timing set, with the device
  // model's deadline check on. A target counts as met on these runs.
  function automatic void vt_perf_refresh_cfg(bit refresh);
    if (refresh) vt_cfg.ctrl |= (32'd1 << CTRL_REF_EN) | (32'd1 << CTRL_REF_PB);
  endfunction

  function automatic void vt_perf_refresh_check(bit refresh);
    for (int ch = 0; ch < 2; ch++)
      if (refresh) vt_dev(ch).start_refresh_check($time, 1'b1, int'(vt_cfg.ref0[3:0]));
    $display("NOTE %s", refresh ? "per-bank refresh on at the nominal rate" : "refresh off");
  endfunction

  task automatic vt_test_perf_seq(int p, bit two_channels, int bytes, real target, string name, bit refresh = 1'b0);
    mdc_axi_agent a = get_agent(p);
    int           beats = 16;
    int           step = PORT_BYTES[p] * beats;
    real          rate;
    vt_perf_set();
    vt_cfg.amap0 = two_channels ? 32'h0010_0A00 : 32'h0010_0A1A;
    vt_cfg.amap1 = VT_PERF_AMAP1;
    vt_perf_refresh_cfg(refresh);
    vt_bring_up();
    vt_perf_refresh_check(refresh);
    vt_record_start();
    for (int off = 0; off < bytes; off += step) void'(a.read(6'((off / step) % 32), 32'h0000_0000 + off, beats - 1));
    a.clear_stats();
    vt_wait_idle(400000, "sequential read stream");
    vt_cycles(4);
    vt_recording = 1'b0;
    rate = real'(a.rd_bytes) / real'(a.last_r - a.first_r + 1);
    $display("RESULT %s: %0d bytes in %0d cycles from the first to the last R beat", name, a.rd_bytes,
             a.last_r - a.first_r + 1);
    for (int ch = 0; ch < 2; ch++) vt_loss_span(name, ch);
    vt_measure(name, rate, target);
    vt_finish();
  endtask

  // Four-port mix, two reads per write, half row hits, auto-precharge policy
  task automatic vt_test_perf_mix(bit refresh = 1'b0);
    longint       start_bytes;
    longint       end_bytes;
    longint       start_at;
    longint       end_at;
    int           window = 8000;
    bit [31:0]    pointer [MDC_NUM_PORTS];
    real          rate;
    string        name = refresh ? "mix_ref" : "mix";
    vt_perf_set();
    // The bank map keeps the reset value, so a continuing access stays in its
    // row, and the page policy is the reset value for mixed traffic (adaptive).
    vt_cfg.amap1  = 32'h0908_0706;
    vt_cfg.amap0  = 32'h0010_0A00;
    vt_cfg.sched1 = 32'h0000_0202;
    vt_cfg.sched0 = 32'h200C_0818;
    vt_perf_refresh_cfg(refresh);
    vt_bring_up();
    vt_perf_refresh_check(refresh);
    $display("NOTE page policy adaptive (SCHED1.PAGE 2), BATCH_MIN 12, reset bank map");
    foreach (pointer[p]) pointer[p] = 32'h0100_0000 * (p + 1);
    for (int i = 0; i < 1500; i++)
      for (int p = 0; p < MDC_NUM_PORTS; p++) begin
        int        len = (128 / PORT_BYTES[p]) - 1;
        bit [31:0] addr;
        if (pct_hit(50)) addr = pointer[p];
        else addr = 32'h0100_0000 * (p + 1) + (32'($urandom_range(32'h3F_FFFF)) & ~32'd127);
        pointer[p] = addr + 128;
        if (i % 3 == 2) void'(get_agent(p).write(6'(i % 8), addr, len));
        else void'(get_agent(p).read(6'(i % 8), addr, len));
      end
    vt_cycles(1700);
    vt_record_start();
    vt_cycles(300);
    start_at = longint'(vt_rec[0].size());
    start_bytes = 0;
    for (int p = 0; p < MDC_NUM_PORTS; p++) start_bytes += get_agent(p).rd_bytes + get_agent(p).w_bytes;
    vt_cycles(window);
    end_at = longint'(vt_rec[0].size());
    end_bytes = 0;
    for (int p = 0; p < MDC_NUM_PORTS; p++) end_bytes += get_agent(p).rd_bytes + get_agent(p).w_bytes;
    for (int p = 0; p < MDC_NUM_PORTS; p++)
      if (get_agent(p).ar_q.size() == 0 && get_agent(p).aw_q.size() == 0)
        vt_fail($sformatf("port %0d ran out of traffic inside the window", p));
    vt_cycles(300);
    vt_recording = 1'b0;
    rate = real'(end_bytes - start_bytes) / real'(window);
    $display("RESULT %s: %0d bytes of R and W data in %0d cycles", name, end_bytes - start_bytes, window);
    for (int ch = 0; ch < 2; ch++) vt_loss_report(name, ch, start_at, end_at);
    vt_measure(refresh ? "mix_ref_bytes_per_cycle" : "mix_bytes_per_cycle", rate, 0.65 * 32.0);
    for (int p = 0; p < MDC_NUM_PORTS; p++) get_agent(p).cut();
    vt_wait_idle(400000, "mix drain");
    vt_finish();
  endtask

  // ==========================================================================
  // Directed back-to-back patterns and the first-legal-cycle fraction
  // ==========================================================================
  int     vt_b2b_cmds;
  int     vt_b2b_first;
  int     vt_b2b_miss_count;
  int     vt_b2b_skipped;
  bit     vt_b2b_full;

  task automatic vt_b2b_settle();
    vt_wait_idle(20000, "pattern");
    vt_cycles(200);
  endtask

  // Counting rules of the full set. The first command of each channel in a
  // pattern is not counted, because the arrival of its request sets its
  // cycle. A traffic command counts only when the chunk it serves entered
  // the queue at least VT_B2B_PICK cycles before its first legal cycle: a
  // chunk inserted in cycle i is in the queue state from i+1, heads may use
  // state two cycles old and the pick is one cycle ahead of the slot, so
  // i+4 is its first possible slot cycle. A maintenance command counts only
  // when its requester held its request in the cycle before its first legal
  // cycle, in which the scheduler picks for that slot. Every command of the
  // sequencer counts.
  localparam int VT_B2B_PICK = 4;

  // Insertion cycle of the chunk a command serves: its own for a column
  // command, that of the next column command to the bank for ACT and PRE
  function automatic longint vt_b2b_chunk_ins(int ch, int i);
    vt_cmd_t c = vt_cmdr[ch][i];
    if (mdc_dev_model::is_col(c.op)) return c.ins;
    for (int j = i + 1; j < vt_cmdr[ch].size(); j++)
      if (mdc_dev_model::is_col(vt_cmdr[ch][j].op) && vt_cmdr[ch][j].bank == c.bank) return vt_cmdr[ch][j].ins;
    return -1;
  endfunction

  function automatic void vt_b2b_eval(string name);
    for (int ch = 0; ch < 2; ch++) begin
      int     cmds = 0;
      int     on_first = 0;
      int     skipped = 0;
      int     seq_cmds = 0;
      longint prev = -1;
      if (vt_cmdr[ch].size() == 0) continue;
      foreach (vt_cmdr[ch][i]) begin
        vt_cmd_t c = vt_cmdr[ch][i];
        longint  legal = c.first;
        bit      counted = (i != 0);
        if (counted) begin
          if (legal <= prev) legal = prev + 1;
          // The sequencer steps through its command list on its own, so each
          // of its commands (PREA, the MRW list with the FSP-OP write) counts.
          if (c.maint && (c.mreq == 2'(MDC_MREQ_SEQ) || c.op == MDC_OP_MRW)) seq_cmds++;
          else if (c.maint) counted = vt_rec[ch][legal-1].mreq[c.mreq];
          else begin
            longint ins = vt_b2b_chunk_ins(ch, i);
            if (ins >= 0 && legal < ins + longint'(VT_B2B_PICK)) counted = 1'b0;
          end
          if (!counted) skipped++;
        end
        prev = c.at;
        if (!counted) continue;
        cmds++;
        if (c.at <= legal) on_first++;
        else begin
          vt_b2b_miss_count++;
          $display("MISS %s ch%0d %s bank %0d cycle %0d first legal %0d bound by %s", name, ch,
                   mdc_dev_model::op_name(c.op), c.bank, vt_rec_base + c.at, vt_rec_base + legal, c.rule);
        end
      end
      vt_b2b_cmds    += cmds;
      vt_b2b_first   += on_first;
      vt_b2b_skipped += skipped;
      $display("RESULT pattern %s ch%0d: %0d commands measured (%0d of the sequencer), %0d on their first legal cycle, %0d not counted",
               name, ch, cmds, seq_cmds, on_first, skipped + 1);
    end
  endfunction

  // In the original set every command of a pattern counts except the first
  // of each channel, whose cycle is set by the arrival of the request.
  task automatic vt_b2b_run(string name, int port, bit [31:0] addr[$], bit write[$], int strb_pct = 100);
    mdc_axi_agent a = get_agent(port);
    int           cmds;
    int           on_first;
    vt_b2b_settle();
    if (vt_b2b_full) vt_record_start();
    for (int ch = 0; ch < 2; ch++) begin
      vt_dev(ch).clear_counts();
      vt_pat_first[ch] = -1;
    end
    foreach (addr[i])
      if (write[i]) void'(a.write(6'(i % 16), addr[i], (32 / PORT_BYTES[port]) - 1, -1, BURST_INCR, strb_pct));
      else void'(a.read(6'(i % 16), addr[i], (32 / PORT_BYTES[port]) - 1));
    vt_wait_idle(20000, name);
    vt_cycles(100);
    if (vt_b2b_full) begin
      vt_recording = 1'b0;
      vt_b2b_eval(name);
      return;
    end
    for (int ch = 0; ch < 2; ch++) begin
      mdc_dev_model device = vt_dev(ch);
      if (device.commands == 0) continue;
      cmds     = device.commands - 1;
      on_first = device.on_first;
      foreach (device.misses[i]) begin
        mdc_dev_miss m = device.misses[i];
        if (m.cyc == vt_pat_first[ch]) begin
          on_first++;
          continue;
        end
        vt_b2b_miss_count++;
        $display("MISS %s ch%0d %s bank %0d cycle %0d first legal %0d bound by %s", name, ch,
                 mdc_dev_model::op_name(m.op), m.bank, m.cyc, m.first_cyc, m.rule);
      end
      on_first--;
      vt_b2b_cmds  += cmds;
      vt_b2b_first += on_first;
      $display("RESULT pattern %s ch%0d: %0d commands measured, %0d on their first legal cycle, cycle %0d not counted",
               name, ch, cmds, on_first, vt_pat_first[ch]);
    end
  endtask

  // --------------------------------------------------------------------------
  // Traffic patterns on one channel
  // --------------------------------------------------------------------------
  task automatic vt_b2b_traffic(int ch, string tag);
    mdc_addr_map map = get_ref().map;
    bit [31:0]   addr[$];
    bit          write[$];

    // tRCD
    addr = '{32'(map.encode(ch, 0, 1, 0))};
    write = '{0};
    vt_b2b_run({tag, "tRCD"}, 1, addr, write);

    // tRRD and tFAW: eight closed banks at once
    addr.delete();
    write.delete();
    for (int b = 0; b < 8; b++) begin
      addr.push_back(32'(map.encode(ch, 4'(b * 2 + b / 8), 2, 0)));
      write.push_back(0);
    end
    vt_b2b_run({tag, "tRRD_tFAW"}, 1, addr, write);

    // tCCD_L, tCCD_S and read spacing on open rows
    addr.delete();
    write.delete();
    for (int i = 0; i < 8; i++) begin
      addr.push_back(32'(map.encode(ch, 0, 1, 6'(8 + i))));
      addr.push_back(32'(map.encode(ch, 2, 2, 6'(8 + i))));
      addr.push_back(32'(map.encode(ch, 4, 2, 6'(8 + i))));
      write.push_back(0);
      write.push_back(0);
      write.push_back(0);
    end
    vt_b2b_run({tag, "tCCD"}, 1, addr, write);

    // tRAS, tRPpb and tRC: two rows of one bank
    addr = '{32'(map.encode(ch, 5, 1, 0)), 32'(map.encode(ch, 5, 7, 0))};
    write = '{0, 0};
    vt_b2b_run({tag, "tRAS_tRP_tRC"}, 1, addr, write);

    // tRTP: a hit on an open row, then a miss
    addr = '{32'(map.encode(ch, 5, 7, 1)), 32'(map.encode(ch, 5, 9, 0))};
    write = '{0, 0};
    vt_b2b_run({tag, "tRTP"}, 1, addr, write);

    // tWTP: a write hit, then a write miss
    addr = '{32'(map.encode(ch, 5, 9, 2)), 32'(map.encode(ch, 5, 11, 0))};
    write = '{1, 1};
    vt_b2b_run({tag, "tWTP"}, 1, addr, write);

    // tRTW and tWTR: reads and writes to open rows of two bank groups
    addr.delete();
    write.delete();
    for (int i = 0; i < 4; i++) begin
      addr.push_back(32'(map.encode(ch, 0, 1, 6'(20 + i))));
      write.push_back(0);
    end
    for (int i = 0; i < 4; i++) begin
      addr.push_back(32'(map.encode(ch, 0, 1, 6'(30 + i))));
      write.push_back(1);
    end
    vt_b2b_run({tag, "tRTW"}, 1, addr, write);
    addr.delete();
    write.delete();
    for (int i = 0; i < 14; i++) begin
      addr.push_back(32'(map.encode(ch, 0, 1, 6'(40 + i))));
      write.push_back(1);
    end
    for (int i = 0; i < 2; i++) begin
      addr.push_back(32'(map.encode(ch, 0, 1, 6'(60 + i))));
      addr.push_back(32'(map.encode(ch, 4, 2, 6'(60 + i))));
      write.push_back(0);
      write.push_back(0);
    end
    vt_b2b_run({tag, "tWTR"}, 1, addr, write);

    // tCCDMW: masked writes to one bank
    addr.delete();
    write.delete();
    for (int i = 0; i < 4; i++) begin
      addr.push_back(32'(map.encode(ch, 2, 2, 6'(30 + i))));
      write.push_back(1);
    end
    vt_b2b_run({tag, "tCCDMW"}, 1, addr, write, 50);

    // tPPD: two row misses at once
    addr = '{32'(map.encode(ch, 0, 5, 0)), 32'(map.encode(ch, 4, 5, 0))};
    write = '{0, 0};
    vt_b2b_run({tag, "tPPD"}, 1, addr, write);

    // tRDA_ACT and tWRA_ACT under the closed page policy
    vt_reg_wr(REG_SCHED1, 32'h0000_0201);
    addr = '{32'(map.encode(ch, 6, 1, 0)), 32'(map.encode(ch, 6, 3, 0))};
    write = '{0, 0};
    vt_b2b_run({tag, "tRDA_ACT"}, 1, addr, write);
    addr = '{32'(map.encode(ch, 7, 1, 0)), 32'(map.encode(ch, 7, 3, 0))};
    write = '{1, 1};
    vt_b2b_run({tag, "tWRA_ACT"}, 1, addr, write);
    vt_reg_wr(REG_SCHED1, vt_cfg.sched1);
  endtask

  // --------------------------------------------------------------------------
  // Maintenance patterns on both channels
  // --------------------------------------------------------------------------
  // Enable bits on top of the fields fixed at bring-up
  task automatic vt_b2b_ctrl(bit [31:0] enables);
    vt_reg_wr(REG_CTRL, vt_cfg.ctrl | (32'd1 << CTRL_SKIP_INIT) | enables);
  endtask

  function automatic int vt_b2b_count_op(int ch, bit [4:0] op);
    int n = 0;
    foreach (vt_cmdr[ch][i]) if (vt_cmdr[ch][i].op == op) n++;
    return n;
  endfunction

  task automatic vt_b2b_wait_op(bit [4:0] op, int count, int limit, string what);
    for (int n = 0; vt_b2b_count_op(0, op) < count || vt_b2b_count_op(1, op) < count; n++) begin
      if (n > limit) begin
        vt_fail($sformatf("%s: %0d %s on each channel not seen within %0d cycles", what, count,
                          mdc_dev_model::op_name(op), limit));
        return;
      end
      @(posedge clk);
    end
  endtask

  // Reads of one chunk each to random banks and rows of a channel
  function automatic void vt_b2b_reads(int ch, int count);
    mdc_addr_map map = get_ref().map;
    for (int i = 0; i < count; i++)
      void'(get_agent(1).read(6'(i % 16), 32'(map.encode(ch, 4'($urandom_range(15)), 16'($urandom_range(3000, 200)),
                                                         6'($urandom_range(63)))), 0));
  endfunction

  task automatic vt_b2b_finish_pattern(string name);
    vt_wait_idle(40000, name);
    vt_cycles(100);
    vt_recording = 1'b0;
    vt_b2b_eval(name);
  endtask

  task automatic vt_b2b_maint(string tag, int sp);
    mdc_timing_set s = vt_ts[sp];
    bit            pb = vt_cfg.ctrl[CTRL_REF_PB];
    int            tick = (s.tick == 0) ? 1 : int'(s.tick);
    int            refi = int'(pb ? s.refipb : s.refiab) * tick;
    longint        start;
    longint        zqs_at[2];

    // Refreshes as they fall due and MR4 reads under row-miss traffic, with
    // the closed page policy so that refreshes find their banks closed
    vt_reg_wr(REG_REF0, 32'h0000_FF08);
    vt_reg_wr(REG_REF1, (32'd1 << REF_MR4_EN) | 32'd2);
    vt_reg_wr(REG_SCHED1, 32'h0000_0201);
    vt_b2b_settle();
    vt_record_start();
    vt_b2b_ctrl(32'd1 << CTRL_REF_EN);
    for (int ch = 0; ch < 2; ch++) begin
      vt_dev(ch).start_refresh_check($time, pb, 8);
      vt_dev(ch).mr4_en = 1'b1;
    end
    start = vt_cycle;
    while (vt_cycle < start + longint'((refi * 4 > 1500) ? refi * 4 : 1500)) begin
      if (get_agent(1).outstanding() < 16) for (int ch = 0; ch < 2; ch++) vt_b2b_reads(ch, 4);
      vt_cycles(8);
    end
    vt_b2b_finish_pattern({tag, "refresh and MRR under traffic"});
    vt_reg_wr(REG_REF1, 32'h0006_0010);
    vt_reg_wr(REG_SCHED1, vt_cfg.sched1);

    // Refreshes pulled in on the idle channel: REFPB or REFAB spacing
    vt_record_start();
    vt_reg_wr(REG_REF0, 32'h0000_1088);
    vt_b2b_wait_op(pb ? MDC_OP_REFPB : MDC_OP_REFAB, 8, 20 * int'(pb ? s.tpbr2pbr : s.trfcab) + 4 * refi + 2000,
                   "refresh pull-in");
    vt_b2b_finish_pattern({tag, "refresh pull-in"});
    vt_reg_wr(REG_REF0, vt_cfg.ref0);
    vt_b2b_ctrl(0);
    for (int ch = 0; ch < 2; ch++) begin
      vt_dev(ch).stop_refresh_check("refresh patterns done");
      vt_dev(ch).mr4_en = 1'b0;
    end

    // Power-down: PREA to PDE, PDX to the next command (tXP)
    vt_reg_wr(REG_PWR0, 32'hFFFF_0010);
    vt_b2b_settle();
    vt_record_start();
    vt_b2b_ctrl(32'd1 << CTRL_PD_EN);
    vt_b2b_wait_op(MDC_OP_PDE, 1, 4000, "power-down entry");
    for (int ch = 0; ch < 2; ch++) vt_b2b_reads(ch, 6);
    vt_wait_idle(20000, "reads after power-down");
    vt_b2b_wait_op(MDC_OP_PDE, 2, 4000, "second power-down entry");
    vt_b2b_ctrl(0);
    for (int ch = 0; ch < 2; ch++) vt_b2b_reads(ch, 6);
    vt_b2b_finish_pattern({tag, "power-down exit"});

    // Self-refresh: PREA to SRE, SRE to SRX (tSR), SRX to the next command (tXSR)
    vt_reg_wr(REG_PWR0, 32'h0020_FFFF);
    vt_b2b_settle();
    vt_record_start();
    vt_b2b_ctrl(32'd1 << CTRL_SR_EN);
    vt_b2b_wait_op(MDC_OP_SRE, 1, 4000, "self-refresh entry");
    for (int ch = 0; ch < 2; ch++) vt_b2b_reads(ch, 6);
    vt_wait_idle(20000, "reads after self-refresh");
    vt_b2b_wait_op(MDC_OP_SRE, 2, 4000, "second self-refresh entry");
    vt_b2b_ctrl(0);
    for (int ch = 0; ch < 2; ch++) vt_b2b_reads(ch, 6);
    vt_b2b_finish_pattern({tag, "self-refresh exit"});
    vt_reg_wr(REG_PWR0, 32'h1000_0040);

    // ZQ calibration: ZQS to ZQL (tZQCAL), ZQL to the next command (tZQLAT).
    // Row misses are queued shortly before ZQL is due, so that traffic waits
    // on tZQLAT.
    vt_reg_wr(REG_CAL0, 32'h0001_0002);
    vt_b2b_settle();
    vt_record_start();
    vt_b2b_ctrl(32'd1 << CTRL_ZQ_EN);
    vt_b2b_wait_op(MDC_OP_ZQS, 1, 40 * tick + 2000, "ZQ start");
    for (int ch = 0; ch < 2; ch++)
      foreach (vt_cmdr[ch][i]) if (vt_cmdr[ch][i].op == MDC_OP_ZQS) zqs_at[ch] = vt_cmdr[ch][i].at;
    for (int ch = 0; ch < 2; ch++) begin
      longint due = zqs_at[ch] + longint'(s.tzqcal) - 40;
      while (longint'(vt_rec[ch].size()) < due) @(posedge clk);
      vt_b2b_reads(ch, 24);
    end
    vt_b2b_wait_op(MDC_OP_ZQL, 1, int'(s.tzqcal) + 4000, "ZQ latch");
    vt_b2b_ctrl(0);
    vt_b2b_finish_pattern({tag, "ZQ calibration"});
    vt_reg_wr(REG_CAL0, 32'h0100_0400);
  endtask

  // Set-point switch with reads queued through it: PREA, the mode-register
  // writes (tMRW, tMRD) and tFC to the first traffic command
  task automatic vt_b2b_switch(string tag, int target);
    bit [31:0] status;
    int        n;
    vt_b2b_settle();
    vt_record_start();
    vt_sc_expect = 1'b1;
    vt_reg_wr(REG_FSP_SWITCH, 32'(target));
    for (int ch = 0; ch < 2; ch++) vt_b2b_reads(ch, 16);
    for (n = 0; n < 40000; n++) begin
      vt_reg_rd(REG_STATUS, status);
      if (!status[STATUS_SWITCH_BUSY]) break;
    end
    if (status[STATUS_ACTIVE_FSP_LSB+:2] != 2'(target))
      vt_fail($sformatf("switch to set point %0d did not finish (STATUS %08h)", target, status));
    vt_sc_check($sformatf("%sswitch to set point %0d", tag, target));
    vt_b2b_finish_pattern($sformatf("%sswitch to set point %0d", tag, target));
  endtask

  // The original set: channel 0, bank groups, top set point
  task automatic vt_test_perf_b2b();
    real fraction;
    vt_perf_set();
    vt_bring_up();
    vt_b2b_traffic(0, "");
    fraction = (vt_b2b_cmds == 0) ? 0.0 : 100.0 * real'(vt_b2b_first) / real'(vt_b2b_cmds);
    $display("RESULT back-to-back set: %0d commands measured, %0d on their first legal cycle, %0d misses",
             vt_b2b_cmds, vt_b2b_first, vt_b2b_miss_count);
    vt_measure("first_legal_cycle_pct", fraction, 98.0);
    vt_finish();
  endtask

  // The full set: traffic patterns on both channels and maintenance
  // patterns, at the top set point and after a switch to the lowest, in the
  // bank-group organization with per-bank refresh and in the 16-bank
  // organization with all-bank refresh. The lowest set point takes CA
  // occupancies of 3 for ACT and MR commands and 2 for the others except
  // column commands, so that occupancy binds some pairs there.
  task automatic vt_test_perf_b2b_full();
    real fraction;
    vt_b2b_full = 1'b1;
    vt_perf_set();
    vt_ts[3].ca_act = 3;
    vt_ts[3].ca_pre = 2;
    vt_ts[3].ca_ref = 2;
    vt_ts[3].ca_mr  = 3;
    vt_ts[3].ca_oth = 2;
    for (int org = 0; org < 2; org++) begin
      string tag = (org != 0) ? "16-bank " : "bank-group ";
      if (org == 1)
        for (int ch = 0; ch < 2; ch++) begin
          vt_dev(ch).reset_state();
          vt_dev(ch).mr16 = 8'h00;
        end
      vt_cfg.ctrl = (org != 0) ? (32'd1 << CTRL_BANK16) : (32'd1 << CTRL_REF_PB);
      vt_bring_up();
      for (int ch = 0; ch < 2; ch++) vt_b2b_traffic(ch, $sformatf("%ssp0 ch%0d ", tag, ch));
      vt_b2b_maint({tag, "sp0 "}, 0);
      vt_b2b_switch(tag, 3);
      for (int ch = 0; ch < 2; ch++) vt_b2b_traffic(ch, $sformatf("%ssp3 ch%0d ", tag, ch));
      vt_b2b_maint({tag, "sp3 "}, 3);
      vt_b2b_settle();
    end
    fraction = (vt_b2b_cmds == 0) ? 0.0 : 100.0 * real'(vt_b2b_first) / real'(vt_b2b_cmds);
    $display("RESULT back-to-back full set: %0d commands measured, %0d on their first legal cycle, %0d misses, %0d not counted",
             vt_b2b_cmds, vt_b2b_first, vt_b2b_miss_count, vt_b2b_skipped);
    vt_measure("first_legal_cycle_pct_full", fraction, 98.0);
    vt_finish();
  endtask

  // ==========================================================================
  // Test list
  // ==========================================================================
  `VT_TEST("perf_seq_npu",     300000, vt_test_perf_seq(1, 1'b1, 262144, 0.85 * 32.0, "npu_seq_read_bytes_per_cycle"))
  `VT_TEST("perf_seq_cpu",     300000, vt_test_perf_seq(0, 1'b0, 131072, 0.85 * 16.0, "cpu_seq_read_bytes_per_cycle"))
  `VT_TEST("perf_mix",         600000, vt_test_perf_mix())
  `VT_TEST("perf_seq_npu_ref", 300000, vt_test_perf_seq(1, 1'b1, 262144, 0.85 * 32.0, "npu_seq_read_ref_bytes_per_cycle", 1'b1))
  `VT_TEST("perf_seq_cpu_ref", 300000, vt_test_perf_seq(0, 1'b0, 131072, 0.85 * 16.0, "cpu_seq_read_ref_bytes_per_cycle", 1'b1))
  `VT_TEST("perf_mix_ref",     600000, vt_test_perf_mix(1'b1))
  `VT_TEST("perf_b2b",         400000, vt_test_perf_b2b())
  `VT_TEST("perf_b2b_full",    2000000, vt_test_perf_b2b_full())
