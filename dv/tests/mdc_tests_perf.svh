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
  localparam int VT_LOSS_TCCDL      = 10;
  localparam int VT_LOSS_TCCDS      = 11;
  localparam int VT_LOSS_RD_SPACING = 12;
  localparam int VT_LOSS_CA         = 13;
  localparam int VT_LOSS_TCCDMW     = 14;
  localparam int VT_LOSS_OFFSET     = 15;
  localparam int VT_LOSS_OTHER      = 16;
  localparam int VT_LOSS_CLASSES    = 17;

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
      VT_LOSS_TCCDL:      return "column tCCD_L";
      VT_LOSS_TCCDS:      return "column tCCD_S";
      VT_LOSS_RD_SPACING: return "column read spacing";
      VT_LOSS_CA:         return "column CA occupancy";
      VT_LOSS_TCCDMW:     return "column tCCDMW";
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
    if (rule == "tRTW") return VT_LOSS_RD_WR;
    if (rule == "tWTR_L" || rule == "tWTR_S") return VT_LOSS_WR_RD;
    foreach (row_rules[i]) if (rule == row_rules[i]) return VT_LOSS_ROW;
    foreach (ref_rules[i]) if (rule == ref_rules[i]) return VT_LOSS_REFRESH;
    if (rule == "tCCD_L") return VT_LOSS_TCCDL;
    if (rule == "tCCD_S") return VT_LOSS_TCCDS;
    if (rule == "read spacing") return VT_LOSS_RD_SPACING;
    if (rule == "CA occupancy") return VT_LOSS_CA;
    if (rule == "tCCDMW") return VT_LOSS_TCCDMW;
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
  function automatic void vt_loss_report(string name, int ch, longint t0, longint t1, output int n[VT_LOSS_CLASSES]);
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
    total = 0;
    for (int k = VT_LOSS_TCCDL; k <= VT_LOSS_TCCDMW; k++) total += n[k];
    $display("RESULT loss %s ch%0d: column spacing %0d cycles (%0.1f%%) in all", name, ch, total,
             100.0 * total / real'(t1 - t0));
  endfunction

  // Data-bus window of a channel: its first to its last data cycle
  function automatic void vt_loss_span(string name, int ch);
    longint first = -1;
    longint last = -1;
    int     n[VT_LOSS_CLASSES];
    foreach (vt_rec[ch][t])
      if (vt_rec[ch][t].busy) begin
        if (first < 0) first = longint'(t);
        last = longint'(t);
      end
    if (first >= 0) vt_loss_report(name, ch, first, last + 1, n);
  endfunction

  // ==========================================================================
  // Buffer occupancy on the request path
  // ==========================================================================
  // Sampled at the falling edge inside the measured window. A port's
  // transaction slots are full while AR or AW waits with ready low, and the
  // write buffer of the current chunk's channel is full while an accepted
  // write waits with wready low (Interface Specification, section 7.6). Read
  // buffer use is not visible at the ports, so it is bounded from above by
  // the chunks of accepted reads whose last R beat has not been sent. The
  // queue count is read from the design, because no port shows it.
  bit     vt_buf_on;
  longint vt_buf_cycles;
  longint vt_buf_ar_full    [MDC_NUM_PORTS];
  longint vt_buf_aw_full    [MDC_NUM_PORTS];
  longint vt_buf_wb_full    [MDC_NUM_PORTS];
  longint vt_buf_ar_free    [MDC_NUM_PORTS];
  longint vt_buf_aw_free    [MDC_NUM_PORTS];
  longint vt_buf_rd_held    [MDC_NUM_PORTS];
  longint vt_buf_wr_held    [MDC_NUM_PORTS];
  longint vt_buf_rb_full    [MDC_NUM_PORTS][2];
  longint vt_buf_rb_sum     [MDC_NUM_PORTS][2];
  longint vt_buf_flight_sum [2];
  int     vt_buf_flight_max [2];
  longint vt_buf_rd_cmds    [2];
  longint vt_buf_rd_beats   [2];

  localparam int VT_RD_BUFFER [MDC_NUM_PORTS] = '{48, 128, 48, 16};
  localparam int VT_RD_SLOTS  [MDC_NUM_PORTS] = '{32, 32, 32, 8};
  localparam int VT_WR_SLOTS  [MDC_NUM_PORTS] = '{16, 16, 16, 4};

  function automatic void vt_buf_clear();
    vt_buf_cycles = 0;
    for (int p = 0; p < MDC_NUM_PORTS; p++) begin
      vt_buf_ar_full[p] = 0;
      vt_buf_aw_full[p] = 0;
      vt_buf_wb_full[p] = 0;
      vt_buf_ar_free[p] = 0;
      vt_buf_aw_free[p] = 0;
      vt_buf_rd_held[p] = 0;
      vt_buf_wr_held[p] = 0;
      for (int ch = 0; ch < 2; ch++) begin
        vt_buf_rb_full[p][ch] = 0;
        vt_buf_rb_sum[p][ch]  = 0;
      end
    end
    for (int ch = 0; ch < 2; ch++) begin
      vt_buf_flight_sum[ch] = 0;
      vt_buf_flight_max[ch] = 0;
    end
  endfunction

  // Chunks of accepted reads of a port per channel whose last beat is not out
  function automatic void vt_buf_read_chunks(int p, output int count[2]);
    mdc_axi_agent a = get_agent(p);
    mdc_addr_map  map = get_ref().map;
    count = '{0, 0};
    foreach (a.rd_out[i]) begin
      mdc_axi_txn t = a.rd_out[i];
      for (int n = 0; n <= t.len; n++) begin
        int        ch;
        bit [3:0]  bank;
        bit [15:0] row;
        bit [5:0]  col;
        if (n < t.len && (t.beat_addr[n+1] >> 5) == (t.beat_addr[n] >> 5)) continue;
        if (t.beats_seen > n) continue;
        if (map.decode(longint'(t.beat_addr[n]), ch, bank, row, col)) count[ch]++;
      end
    end
  endfunction

  function automatic bit vt_buf_w_owed(int p);
    mdc_axi_agent a = get_agent(p);
    foreach (a.wr_out[i]) if (a.wr_out[i].w_beats <= a.wr_out[i].len) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void vt_buf_sample();
    for (int ch = 0; ch < 2; ch++) begin
      if (phy_cmd_valid[ch] && phy_cmd_op[5*ch+:5] == MDC_OP_RD) vt_buf_rd_cmds[ch]++;
      if (phy_rd_valid[ch]) vt_buf_rd_beats[ch]++;
    end
    if (vt_buf_on) begin
      bit [3:0] ar_wait = {axi3_arvalid & ~axi3_arready, axi2_arvalid & ~axi2_arready,
                           axi1_arvalid & ~axi1_arready, axi0_arvalid & ~axi0_arready};
      bit [3:0] aw_wait = {axi3_awvalid & ~axi3_awready, axi2_awvalid & ~axi2_awready,
                           axi1_awvalid & ~axi1_awready, axi0_awvalid & ~axi0_awready};
      bit [3:0] w_wait  = {axi3_wvalid & ~axi3_wready, axi2_wvalid & ~axi2_wready,
                           axi1_wvalid & ~axi1_wready, axi0_wvalid & ~axi0_wready};
      vt_buf_cycles++;
      for (int p = 0; p < MDC_NUM_PORTS; p++) begin
        int count[2];
        if (ar_wait[p]) vt_buf_ar_full[p]++;
        if (aw_wait[p]) vt_buf_aw_full[p]++;
        if (ar_wait[p] && get_agent(p).rd_out.size() < VT_RD_SLOTS[p]) vt_buf_ar_free[p]++;
        if (aw_wait[p] && get_agent(p).wr_out.size() < VT_WR_SLOTS[p]) vt_buf_aw_free[p]++;
        vt_buf_rd_held[p] += longint'(get_agent(p).rd_out.size());
        vt_buf_wr_held[p] += longint'(get_agent(p).wr_out.size());
        if (w_wait[p] && vt_buf_w_owed(p)) vt_buf_wb_full[p]++;
        vt_buf_read_chunks(p, count);
        for (int ch = 0; ch < 2; ch++) begin
          vt_buf_rb_sum[p][ch] += longint'(count[ch]);
          if (count[ch] >= VT_RD_BUFFER[p]) vt_buf_rb_full[p][ch]++;
        end
      end
      for (int ch = 0; ch < 2; ch++) begin
        int flight = int'(vt_buf_rd_cmds[ch] - vt_buf_rd_beats[ch] / 2);
        vt_buf_flight_sum[ch] += longint'(flight);
        if (flight > vt_buf_flight_max[ch]) vt_buf_flight_max[ch] = flight;
      end
    end
  endfunction

  always @(negedge clk) vt_buf_sample();

  function automatic string vt_pct(longint part, longint whole);
    return $sformatf("%6.1f%%", (whole == 0) ? 0.0 : 100.0 * real'(part) / real'(whole));
  endfunction

  // Command-bus slots taken by the commands of a channel in [t0, t1)
  function automatic void vt_cmd_bus(int ch, longint t0, longint t1, output int act, output int col,
                                     output int pre, output int other, output int slots);
    mdc_timing_set s = vt_ts[0];
    act   = 0;
    col   = 0;
    pre   = 0;
    other = 0;
    slots = 0;
    foreach (vt_cmdr[ch][i]) begin
      vt_cmd_t c = vt_cmdr[ch][i];
      if (c.at < t0 || c.at >= t1) continue;
      if (c.op == MDC_OP_ACT) begin
        act++;
        slots += int'(s.ca_act);
      end else if (mdc_dev_model::is_col(c.op)) begin
        col++;
        slots += int'(s.ca_col);
      end else if (mdc_dev_model::is_pre(c.op)) begin
        pre++;
        slots += int'(s.ca_pre);
      end else begin
        other++;
        slots += int'((c.op == MDC_OP_REFAB || c.op == MDC_OP_REFPB) ? s.ca_ref : s.ca_mr);
      end
    end
  endfunction

  // Port rows of the buffer table: transaction slots and write buffers
  function automatic void vt_buf_port_rows();
    $display("MEASURE   %-40s %8s %8s %8s %8s", "port, share of the window", "p0", "p1", "p2", "p3");
    $display("MEASURE   %-40s %8.1f %8.1f %8.1f %8.1f", "mean reads holding a slot",
             real'(vt_buf_rd_held[0]) / real'(vt_buf_cycles), real'(vt_buf_rd_held[1]) / real'(vt_buf_cycles),
             real'(vt_buf_rd_held[2]) / real'(vt_buf_cycles), real'(vt_buf_rd_held[3]) / real'(vt_buf_cycles));
    $display("MEASURE   %-40s %8.1f %8.1f %8.1f %8.1f", "mean writes holding a slot",
             real'(vt_buf_wr_held[0]) / real'(vt_buf_cycles), real'(vt_buf_wr_held[1]) / real'(vt_buf_cycles),
             real'(vt_buf_wr_held[2]) / real'(vt_buf_cycles), real'(vt_buf_wr_held[3]) / real'(vt_buf_cycles));
    $display("MEASURE   %-40s %s %s %s %s", "AR waits", vt_pct(vt_buf_ar_full[0], vt_buf_cycles),
             vt_pct(vt_buf_ar_full[1], vt_buf_cycles), vt_pct(vt_buf_ar_full[2], vt_buf_cycles),
             vt_pct(vt_buf_ar_full[3], vt_buf_cycles));
    $display("MEASURE   %-40s %s %s %s %s", "AW waits", vt_pct(vt_buf_aw_full[0], vt_buf_cycles),
             vt_pct(vt_buf_aw_full[1], vt_buf_cycles), vt_pct(vt_buf_aw_full[2], vt_buf_cycles),
             vt_pct(vt_buf_aw_full[3], vt_buf_cycles));
    $display("MEASURE   %-40s %s %s %s %s", "AR waits with a read slot free", vt_pct(vt_buf_ar_free[0], vt_buf_cycles),
             vt_pct(vt_buf_ar_free[1], vt_buf_cycles), vt_pct(vt_buf_ar_free[2], vt_buf_cycles),
             vt_pct(vt_buf_ar_free[3], vt_buf_cycles));
    $display("MEASURE   %-40s %s %s %s %s", "AW waits with a write slot free", vt_pct(vt_buf_aw_free[0], vt_buf_cycles),
             vt_pct(vt_buf_aw_free[1], vt_buf_cycles), vt_pct(vt_buf_aw_free[2], vt_buf_cycles),
             vt_pct(vt_buf_aw_free[3], vt_buf_cycles));
    $display("MEASURE   %-40s %s %s %s %s", "W waits, write buffer full", vt_pct(vt_buf_wb_full[0], vt_buf_cycles),
             vt_pct(vt_buf_wb_full[1], vt_buf_cycles), vt_pct(vt_buf_wb_full[2], vt_buf_cycles),
             vt_pct(vt_buf_wb_full[3], vt_buf_cycles));
  endfunction

  // Loss classes, buffer occupancy and command-bus demand of the window
  function automatic void vt_buf_table(string name, longint t0, longint t1, int loss[2][VT_LOSS_CLASSES]);
    longint window = t1 - t0;
    int     urg_rsv = int'(vt_cfg.txq_cfg[5:0]);
    $display("MEASURE table %s, %0d cycles, share of the window per channel", name, window);
    $display("MEASURE   %-40s %8s %8s", "item", "ch0", "ch1");
    for (int k = 0; k < VT_LOSS_CLASSES; k++)
      if (loss[0][k] != 0 || loss[1][k] != 0)
        $display("MEASURE   %-40s %s %s", k == VT_LOSS_DATA ? "data" : {"idle: ", vt_loss_name(k)},
                 vt_pct(longint'(loss[0][k]), window), vt_pct(longint'(loss[1][k]), window));
    begin
      int full[2] = '{0, 0};
      for (int ch = 0; ch < 2; ch++)
        for (longint t = t0; t < t1; t++) if (vt_rec[ch][t].count >= 48 - urg_rsv) full[ch]++;
      $display("MEASURE   %-40s %s %s", $sformatf("queue at admission limit (%0d, design)", 48 - urg_rsv),
               vt_pct(longint'(full[0]), window), vt_pct(longint'(full[1]), window));
    end
    for (int p = 0; p < MDC_NUM_PORTS; p++)
      $display("MEASURE   %-40s %s %s", $sformatf("port %0d reads at read buffer (%0d chunks)", p, VT_RD_BUFFER[p]),
               vt_pct(vt_buf_rb_full[p][0], vt_buf_cycles), vt_pct(vt_buf_rb_full[p][1], vt_buf_cycles));
    for (int p = 0; p < MDC_NUM_PORTS; p++)
      $display("MEASURE   %-40s %8.1f %8.1f", $sformatf("port %0d mean read chunks outstanding", p),
               real'(vt_buf_rb_sum[p][0]) / real'(vt_buf_cycles), real'(vt_buf_rb_sum[p][1]) / real'(vt_buf_cycles));
    for (int ch = 0; ch < 2; ch++) begin
      int act;
      int col;
      int pre;
      int other;
      int slots;
      vt_cmd_bus(ch, t0, t1, act, col, pre, other, slots);
      $display("MEASURE   ch%0d reads at the PHY: mean %0.2f, most %0d", ch,
               real'(vt_buf_flight_sum[ch]) / real'(vt_buf_cycles), vt_buf_flight_max[ch]);
      $display("MEASURE   ch%0d command bus: %0d ACT, %0d column, %0d PRE, %0d other take %0d of %0d slots (%0.1f%%), %0.3f slots per data cycle",
               ch, act, col, pre, other, slots, window, 100.0 * real'(slots) / real'(window),
               (col == 0) ? 0.0 : real'(slots) / real'(2 * col));
    end
    vt_buf_port_rows();
  endfunction

  // ==========================================================================
  // Throughput measurements
  // ==========================================================================
  // Bank map of every throughput test. The channel changes every 128 bytes
  // (CH_BIT 2), so a 128-byte access stays in one bank and needs one ACT.
  // Bank bits 2 and 3 (the group) come from D[3:2] and bits 0 and 1 from
  // D[9:8], so consecutive 128-byte blocks of a channel rotate through the
  // four groups and a sequential stream interleaves them.
  localparam bit [31:0] VT_PERF_AMAP0 = 32'h0010_0A02;
  localparam bit [31:0] VT_PERF_AMAP1 = 32'h0302_0908;

  // Per-bank refresh at the nominal rate of the timing set, with the device
  // model's deadline check on. A target counts as met on these runs.
  function automatic void vt_perf_refresh_cfg(bit refresh);
    if (refresh) vt_cfg.ctrl |= (32'd1 << CTRL_REF_EN) | (32'd1 << CTRL_REF_PB);
  endfunction

  // Register settings of a tuning run: +amap0=, +amap1=, +sched0=, +sched1=
  // and +txq_cfg= (hexadecimal) replace the values of the test.
  function automatic void vt_perf_knobs();
    bit [31:0] value;
    if ($value$plusargs("amap0=%h", value)) vt_cfg.amap0 = value;
    if ($value$plusargs("amap1=%h", value)) vt_cfg.amap1 = value;
    if ($value$plusargs("sched0=%h", value)) vt_cfg.sched0 = value;
    if ($value$plusargs("sched1=%h", value)) vt_cfg.sched1 = value;
    if ($value$plusargs("txq_cfg=%h", value)) vt_cfg.txq_cfg = value;
    $display("NOTE AMAP0 %08h, AMAP1 %08h, SCHED0 %08h, SCHED1 %08h, TXQ_CFG %08h", vt_cfg.amap0, vt_cfg.amap1,
             vt_cfg.sched0, vt_cfg.sched1, vt_cfg.txq_cfg);
  endfunction

  function automatic void vt_perf_refresh_check(bit refresh);
    for (int ch = 0; ch < 2; ch++)
      if (refresh) vt_dev(ch).start_refresh_check($time, 1'b1, int'(vt_cfg.ref0[3:0]));
    $display("NOTE %s", refresh ? "per-bank refresh on at the nominal rate" : "refresh off");
  endfunction

  task automatic vt_test_perf_seq(int p, bit two_channels, int bytes, real target, string name, bit refresh = 1'b0,
                                  bit late = 1'b0);
    mdc_axi_agent a = get_agent(p);
    int           beats = 16;
    int           step = PORT_BYTES[p] * beats;
    real          rate;
    vt_perf_set(late);
    vt_cfg.amap0 = two_channels ? VT_PERF_AMAP0 : 32'h0010_0A1A;
    vt_cfg.amap1 = VT_PERF_AMAP1;
    vt_perf_knobs();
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
  task automatic vt_test_perf_mix(bit refresh = 1'b0, bit late = 1'b0);
    longint       start_bytes;
    longint       end_bytes;
    longint       start_at;
    longint       end_at;
    int           window = 8000;
    bit [31:0]    pointer [MDC_NUM_PORTS];
    real          rate;
    int           loss [2][VT_LOSS_CLASSES];
    string        name = {refresh ? "mix_ref" : "mix", late ? "_late" : ""};
    vt_perf_set(late);
    // Adaptive page policy, and write batches that start at WR_HI 32 (the
    // write cap) and end at WR_LO 16
    vt_cfg.amap0  = VT_PERF_AMAP0;
    vt_cfg.amap1  = VT_PERF_AMAP1;
    vt_cfg.sched1 = 32'h0000_0202;
    vt_cfg.sched0 = 32'h200C_1020;
    vt_perf_knobs();
    vt_perf_refresh_cfg(refresh);
    vt_bring_up();
    vt_perf_refresh_check(refresh);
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
    vt_buf_clear();
    vt_buf_on = 1'b1;
    vt_cycles(window);
    vt_buf_on = 1'b0;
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
    for (int ch = 0; ch < 2; ch++) vt_loss_report(name, ch, start_at, end_at, loss[ch]);
    vt_buf_table(name, start_at, end_at, loss);
    vt_measure({name, "_bytes_per_cycle"}, rate, 0.65 * 32.0);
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
  // Write-high turn against BATCH_MIN
  // ==========================================================================
  // Writes open four rows of channel 0 first, so that the read batch under
  // test starts at length 0 with every read a row hit. The reads are queued
  // far past BATCH_MIN, and writes past WR_HI join once the first read has
  // issued. No other turn cause can hold: BATCH_MAX is 0, starvation is off
  // and reads stay eligible until the turn.
  task automatic vt_test_sched_wrhi_min();
    mdc_addr_map map;
    int          batch_min = 20;
    int          wr_hi = 4;
    int          reads = 36;
    int          writes = 6;
    int          reads_issued = 0;
    int          reads_before_turn = -1;
    int          n;
    vt_cfg.sched1  = 32'h0000_0200;
    vt_cfg.sched0  = {10'd0, 6'(batch_min), 10'd0, 6'(wr_hi)};
    vt_cfg.txq_cfg = 32'h0000_2004;
    vt_bring_up();
    map = get_ref().map;

    // Rows 5 of banks 0 to 3 open, direction write
    for (int b = 0; b < 4; b++) void'(get_agent(0).write(6'(b), 32'(map.encode(0, 4'(b), 5, 0)), 1));
    vt_wait_idle(20000, "row opening writes");
    vt_cycles(50);

    // Read batch of row hits to banks 0 and 1
    for (int i = 0; i < reads; i++) void'(get_agent(0).read(6'(i % 16), 32'(map.encode(0, 4'(i % 2), 5, 6'(1 + i / 2))), 1));
    // The slot is sampled between edges
    for (n = 0; n < 5000 && !(phy_cmd_valid[0] && phy_cmd_op[4:0] == MDC_OP_RD); n++) @(negedge clk);
    for (int j = 0; j < writes; j++) void'(get_agent(2).write(6'(j), 32'(map.encode(0, 4'(2 + j % 2), 5, 6'(1 + j / 2))), 1));

    // Reads on channel 0 up to the first write
    for (n = 0; n < 5000 && reads_before_turn < 0; n++) begin
      if (phy_cmd_valid[0] && phy_cmd_op[4:0] == MDC_OP_RD) reads_issued++;
      if (phy_cmd_valid[0] && (phy_cmd_op[4:0] == MDC_OP_WR || phy_cmd_op[4:0] == MDC_OP_MWR))
        reads_before_turn = reads_issued;
      @(negedge clk);
    end
    vt_wait_idle(20000, "read batch and writes");
    $display("RESULT sched_wrhi_min: %0d RD of the batch before the first WR, BATCH_MIN %0d, WR_HI %0d, %0d reads queued",
             reads_before_turn, batch_min, wr_hi, reads);
    if (reads_before_turn < 0) vt_fail("no write issued on channel 0");
    else if (reads_before_turn < batch_min)
      vt_fail($sformatf("read batch turned to writes after %0d RD, before BATCH_MIN %0d (section 11.3)",
                        reads_before_turn, batch_min));
    else if (reads_before_turn >= reads) vt_fail("the writes waited for the read batch to run dry, WR_HI never turned it");
    vt_finish();
  endtask

  // ==========================================================================
  // Test list
  // ==========================================================================
  `VT_TEST("perf_seq_npu",     300000, vt_test_perf_seq(1, 1'b1, 262144, 0.85 * 32.0, "npu_seq_read_bytes_per_cycle"))
  `VT_TEST("perf_seq_cpu",     300000, vt_test_perf_seq(0, 1'b0, 131072, 0.85 * 16.0, "cpu_seq_read_bytes_per_cycle"))
  `VT_TEST("perf_mix",         600000, vt_test_perf_mix())
  `VT_TEST("perf_seq_npu_late", 300000, vt_test_perf_seq(1, 1'b1, 262144, 0.85 * 32.0, "npu_seq_read_late_bytes_per_cycle", 1'b0, 1'b1))
  `VT_TEST("perf_seq_cpu_late", 300000, vt_test_perf_seq(0, 1'b0, 131072, 0.85 * 16.0, "cpu_seq_read_late_bytes_per_cycle", 1'b0, 1'b1))
  `VT_TEST("perf_mix_late",     600000, vt_test_perf_mix(1'b0, 1'b1))
  `VT_TEST("perf_seq_npu_ref", 300000, vt_test_perf_seq(1, 1'b1, 262144, 0.85 * 32.0, "npu_seq_read_ref_bytes_per_cycle", 1'b1))
  `VT_TEST("perf_seq_cpu_ref", 300000, vt_test_perf_seq(0, 1'b0, 131072, 0.85 * 16.0, "cpu_seq_read_ref_bytes_per_cycle", 1'b1))
  `VT_TEST("perf_mix_ref",     600000, vt_test_perf_mix(1'b1))
  `VT_TEST("perf_seq_npu_ref_late", 300000, vt_test_perf_seq(1, 1'b1, 262144, 0.85 * 32.0, "npu_seq_read_ref_late_bytes_per_cycle", 1'b1, 1'b1))
  `VT_TEST("perf_seq_cpu_ref_late", 300000, vt_test_perf_seq(0, 1'b0, 131072, 0.85 * 16.0, "cpu_seq_read_ref_late_bytes_per_cycle", 1'b1, 1'b1))
  `VT_TEST("perf_mix_ref_late",     600000, vt_test_perf_mix(1'b1, 1'b1))
  `VT_TEST("perf_b2b",         400000, vt_test_perf_b2b())
  `VT_TEST("perf_b2b_full",    2000000, vt_test_perf_b2b_full())
  `VT_TEST("sched_wrhi_min",   200000, vt_test_sched_wrhi_min())
