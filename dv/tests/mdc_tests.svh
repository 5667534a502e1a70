// ============================================================================
// mdc_tests.svh : top-level tests, included in the harness module
// ============================================================================

  import mdc_ref_pkg::*;

  localparam int VT_FAULT_DROP  = 1;
  localparam int VT_FAULT_LATE1 = 2;
  localparam int VT_FAULT_LATE2 = 3;

  // ==========================================================================
  // Harness hooks
  // ==========================================================================
  function automatic mdc_dev_model vt_dev(int ch);
    return dev(ch);
  endfunction

  task automatic vt_reg_wr(bit [11:0] addr, bit [31:0] data);
    u_apb.write(addr, data);
  endtask

  task automatic vt_reg_rd(bit [11:0] addr, output bit [31:0] data);
    u_apb.read(addr, data);
  endtask

  function automatic void vt_phy_fault(int ch, int kind);
    // Each PHY instance has its own fault enum type in the simulator.
    // verilator lint_off ENUMVALUE
    case (kind)
      VT_FAULT_DROP:  if (ch == 0) g_phy[0].u_phy.inject_fault(g_phy[0].u_phy.FAULT_DROP);
                      else g_phy[1].u_phy.inject_fault(g_phy[1].u_phy.FAULT_DROP);
      VT_FAULT_LATE1: if (ch == 0) g_phy[0].u_phy.inject_fault(g_phy[0].u_phy.FAULT_LATE1);
                      else g_phy[1].u_phy.inject_fault(g_phy[1].u_phy.FAULT_LATE1);
      default:        if (ch == 0) g_phy[0].u_phy.inject_fault(g_phy[0].u_phy.FAULT_LATE2);
                      else g_phy[1].u_phy.inject_fault(g_phy[1].u_phy.FAULT_LATE2);
    endcase
    // verilator lint_on ENUMVALUE
  endfunction

  // One read return offset for every burst of both channels
  function automatic void vt_phy_offset(int offset);
    g_phy[0].u_phy.rd_k_random = 1'b0;
    g_phy[1].u_phy.rd_k_random = 1'b0;
    g_phy[0].u_phy.rd_k_fixed  = offset;
    g_phy[1].u_phy.rd_k_fixed  = offset;
  endfunction

  function automatic int vt_phy_faults_done(int ch);
    return (ch == 0) ? g_phy[0].u_phy.faults_done : g_phy[1].u_phy.faults_done;
  endfunction

  // Reset is asserted and released at a falling edge, away from the edge
  // that samples it.
  task automatic vt_set_reset(bit on, bit at_once = 1'b0);
    if (!at_once) @(negedge clk);
    rst_n = !on;
  endtask

  // ==========================================================================
  // State
  // ==========================================================================

  typedef struct {
    bit [31:0] ctrl;
    bit [31:0] amap0;
    bit [31:0] amap1;
    bit [31:0] xor01;
    bit [31:0] xor23;
    bit [31:0] txq_cfg;
    bit [31:0] sched0;
    bit [31:0] sched1;
    bit [31:0] phy_cfg;
    bit [31:0] ref0;
    bit [31:0] qos      [MDC_NUM_PORTS];
  } vt_cfg_t;

  vt_cfg_t       vt_cfg;
  mdc_timing_set vt_ts     [MDC_NUM_FSP];
  longint        vt_cycle;
  int            vt_failures;
  string         vt_name;

  always @(posedge clk) vt_cycle <= vt_cycle + 1;

  // Command counts per channel, seen on the PHY slot
  int            vt_cmds   [2];
  longint        vt_last_data [2];
  longint        vt_pat_first [2];
  bit            vt_trace = $test$plusargs("vt_trace");

  always @(posedge clk) begin
    for (int ch = 0; ch < 2; ch++) begin
      if (rst_n && phy_cmd_valid[ch]) begin
        vt_cmds[ch]++;
        if (vt_trace)
          $display("TRACE ch%0d cycle %0d (%0d ps) %s bank %0d row %0d col %0d ap %0d", ch, vt_cycle, $time,
                   mdc_dev_model::op_name(phy_cmd_op[5*ch+:5]), phy_cmd_bank[4*ch+:4], phy_cmd_row[16*ch+:16],
                   phy_cmd_col[6*ch+:6], phy_cmd_ap[ch]);
        if (vt_pat_first[ch] < 0) vt_pat_first[ch] = vt_cycle;
      end
      if (phy_rd_valid[ch] || phy_wr_valid[ch]) vt_last_data[ch] = vt_cycle;
    end
  end

  // ==========================================================================
  // Results
  // ==========================================================================
  function automatic void vt_fail(string msg);
    vt_failures++;
    $display("FAIL %s: %s", vt_name, msg);
  endfunction

  function automatic void vt_measure(string name, real value, real target, bit at_least = 1'b1);
    bit ok = at_least ? (value >= target) : (value <= target);
    $display("MEASURE %s %0.2f target %0.2f", name, value, target);
    if (!ok) vt_fail($sformatf("%s %0.2f misses its target %0.2f", name, value, target));
  endfunction

  function automatic void vt_finish();
    mdc_ref_model rm = get_ref();
    int           axi_errors = 0;
    for (int p = 0; p < MDC_NUM_PORTS; p++) axi_errors += get_agent(p).errors;
    $display("RESULT %s: %0d reads, %0d writes, %0d beats and %0d bytes checked, %0d SLVERR and %0d DECERR beats",
             vt_name, rm.reads_done, rm.writes_done, rm.beats_checked, rm.bytes_checked, rm.slverr_beats,
             rm.decerr_beats);
    for (int ch = 0; ch < 2; ch++)
      $display("RESULT %s: channel %0d %0d commands, %0d timing violations", vt_name, ch, vt_cmds[ch],
               vt_dev(ch).violations);
    if (rm.errors != 0) vt_fail($sformatf("%0d reference model errors", rm.errors));
    if (axi_errors != 0) vt_fail($sformatf("%0d AXI protocol errors", axi_errors));
    if (phy_errors() != 0) vt_fail($sformatf("%0d PHY model errors", phy_errors()));
    for (int ch = 0; ch < 2; ch++)
      if (vt_dev(ch).violations != 0) vt_fail($sformatf("channel %0d timing violations", ch));
    if (u_join.finish() != 0) vt_fail("aligned all-bank refresh split (section 12.7)");
    if (vt_failures == 0) $display("PASS %s, %0d cycles", vt_name, cycles);
    else $fatal(1, "%s failed", vt_name);
    $finish;
  endfunction

  // ==========================================================================
  // Waits
  // ==========================================================================
  function automatic bit vt_all_idle();
    for (int p = 0; p < MDC_NUM_PORTS; p++) if (!get_agent(p).idle()) return 1'b0;
    return 1'b1;
  endfunction

  task automatic vt_wait_idle(int limit, string what);
    int n = 0;
    while (!vt_all_idle()) begin
      @(posedge clk);
      n++;
      if (n > limit) begin
        for (int p = 0; p < MDC_NUM_PORTS; p++) begin
          mdc_axi_agent a = get_agent(p);
          foreach (a.wr_out[i])
            $display("  outstanding %s, %0d W beats sent", a.wr_out[i].describe(), a.wr_out[i].w_beats);
          foreach (a.rd_out[i])
            $display("  outstanding %s, %0d R beats seen", a.rd_out[i].describe(), a.rd_out[i].beats_seen);
          $display("  port %0d: %0d AW, %0d W and %0d AR not yet accepted", p, a.aw_q.size(), a.w_q.size(),
                   a.ar_q.size());
        end
        $display("FAIL %s: %s did not complete within %0d cycles", vt_name, what, limit);
        $fatal(1, "%s timed out", vt_name);
      end
    end
  endtask

  task automatic vt_wait_txn(mdc_axi_txn t, int limit);
    int n = 0;
    while (!t.done) begin
      @(posedge clk);
      n++;
      if (n > limit) begin
        $display("FAIL %s: %s did not complete within %0d cycles", vt_name, t.describe(), limit);
        $fatal(1, "%s timed out", vt_name);
      end
    end
  endtask

  task automatic vt_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // ==========================================================================
  // Bring-up
  // ==========================================================================
  function automatic void vt_default_cfg();
    vt_cfg.ctrl    = '0;
    vt_cfg.amap0   = 32'h0010_0A02;
    vt_cfg.amap1   = 32'h0908_0706;
    vt_cfg.xor01   = '0;
    vt_cfg.xor23   = '0;
    vt_cfg.txq_cfg = 32'h0800_2004;
    vt_cfg.sched0  = 32'h200C_0818;
    vt_cfg.sched1  = 32'h0000_0200;
    vt_cfg.phy_cfg = 32'h0000_0140;
    vt_cfg.ref0    = 32'h0000_2088;
    foreach (vt_cfg.qos[p]) vt_cfg.qos[p] = 32'h0200_1040;
    for (int sp = 0; sp < MDC_NUM_FSP; sp++) vt_ts[sp] = mdc_timing_set::lpddr5_like(u_clkm.period_ps[sp], sp);
  endfunction

  // Timing set of the throughput measurements: a two-cycle read window,
  // because a four-cycle window caps reads at one every four cycles.
  // A trained PHY returns every burst at one latency, so the PHY models hold
  // one read return offset for the whole run: the start of the window, or its
  // end for the _late tests. +rd_offset=N sets it directly. The traffic seed
  // does not choose the offset.
  function automatic void vt_perf_set(bit window_end = 1'b0);
    int offset;
    vt_ts[0].rwin = 1;
    offset = window_end ? int'(vt_ts[0].rwin) : 0;
    void'($value$plusargs("rd_offset=%d", offset));
    if (offset < 0 || offset > int'(vt_ts[0].rwin)) begin
      vt_fail($sformatf("read return offset %0d outside the window 0 to %0d", offset, vt_ts[0].rwin));
      $fatal(1, "%s: bad read return offset", vt_name);
    end
    vt_phy_offset(offset);
    $display("NOTE read bursts return at offset %0d of a %0d-cycle window on every read of the run", offset,
             vt_ts[0].rwin + 1);
  endfunction

  task automatic vt_program_sets();
    for (int sp = 0; sp < MDC_NUM_FSP; sp++) begin
      mdc_timing_set s = vt_ts[sp];
      s.pack();
      for (int w = 0; w < TSET_WORDS; w++) vt_reg_wr(REG_TSET_SHADOW + REG_TSET_STRIDE * 12'(sp) + 12'(4 * w), s.words[w]);
    end
    vt_reg_wr(REG_COMMIT, 32'hF);
  endtask

  task automatic vt_program_cfg();
    vt_reg_wr(REG_AMAP0, vt_cfg.amap0);
    vt_reg_wr(REG_AMAP1, vt_cfg.amap1);
    vt_reg_wr(REG_AMAP_XOR01, vt_cfg.xor01);
    vt_reg_wr(REG_AMAP_XOR23, vt_cfg.xor23);
    vt_reg_wr(REG_TXQ_CFG, vt_cfg.txq_cfg);
    vt_reg_wr(REG_SCHED0, vt_cfg.sched0);
    vt_reg_wr(REG_SCHED1, vt_cfg.sched1);
    vt_reg_wr(REG_PHY_CFG, vt_cfg.phy_cfg);
    vt_reg_wr(REG_REF0, vt_cfg.ref0);
    for (int p = 0; p < MDC_NUM_PORTS; p++) vt_reg_wr(REG_QOS_P0 + 12'(4 * p), vt_cfg.qos[p]);
    get_ref().map.set_regs(vt_cfg.amap0, vt_cfg.amap1, vt_cfg.xor01, vt_cfg.xor23);
  endtask

  task automatic vt_wait_init(int limit);
    bit [31:0] status;
    int        n = 0;
    do begin
      vt_reg_rd(REG_STATUS, status);
      n++;
      if (n > limit) begin
        vt_fail("STATUS.INIT_DONE never set");
        $fatal(1, "%s: initialization did not finish", vt_name);
      end
    end while (!status[STATUS_INIT_DONE]);
  endtask

  task automatic vt_reset_pulse(int length);
    vt_set_reset(1'b1);
    vt_cycles(length);
    vt_set_reset(1'b0);
  endtask

  // Boot set point 0 without device commands. The device models start in
  // FSP 0 with the boot table loaded and every bank closed.
  task automatic vt_bring_up();
    vt_use_bfm = 1'b1;
    vt_reset_pulse(16);
    for (int sp = 0; sp < MDC_NUM_FSP; sp++) program_set(sp, vt_ts[sp]);
    for (int ch = 0; ch < 2; ch++) begin
      mdc_dev_model device = vt_dev(ch);
      device.set_active(0);
      device.preload_mr(0, vt_ts[0]);
      device.bank16    = vt_cfg.ctrl[CTRL_BANK16];
      device.refpb_faw = vt_cfg.ctrl[CTRL_REFPB_FAW];
    end
    u_clkm.set_point(0);
    vt_program_cfg();
    vt_reg_wr(REG_CTRL, vt_cfg.ctrl | (32'd1 << CTRL_SKIP_INIT) | (32'd1 << CTRL_INIT_START));
    vt_wait_init(1000);
    g_phy[0].u_phy.check_mr_at_switch = 1'b1;
    g_phy[1].u_phy.check_mr_at_switch = 1'b1;
    g_phy[0].u_phy.fsp_at_last_switch = 0;
    g_phy[1].u_phy.fsp_at_last_switch = 0;
    if (!vt_cfg.ctrl[CTRL_REF_EN])
      $display("NOTE %s runs with refresh disabled (CTRL.REF_EN 0), so refresh deadlines are not checked", vt_name);
  endtask

  // ==========================================================================
  // Traffic generation
  // ==========================================================================
  function automatic mdc_axi_txn vt_random_txn(int p, bit write, bit [31:0] base, int span, int max_len,
                                               int id_range);
    mdc_axi_agent a = get_agent(p);
    int           wsize = $clog2(PORT_BYTES[p]);
    int           kind = int'($urandom_range(99));
    int           size = pct_hit(60) ? wsize : int'($urandom_range(wsize));
    int           burst;
    int           len;
    int           total;
    bit [31:0]    addr;
    bit [5:0]     id = 6'($urandom_range(id_range - 1));
    if (kind < 70) begin
      burst = BURST_INCR;
      len   = pct_hit(85) ? int'($urandom_range(15)) : int'($urandom_range(max_len));
    end else if (kind < 85) begin
      burst = BURST_WRAP;
      len   = (2 << $urandom_range(3)) - 1;
    end else begin
      burst = BURST_FIXED;
      len   = int'($urandom_range(15));
    end
    total = (len + 1) << size;
    if (total > span / 2) begin
      len   = (span / 2 >> size) - 1;
      total = (len + 1) << size;
      if (burst == BURST_WRAP) begin
        burst = BURST_INCR;
      end
    end
    addr = base + $urandom_range(span - total - 64);
    if (burst == BURST_WRAP || !pct_hit(30)) addr &= ~((32'd1 << size) - 1);
    if (write) return a.write(id, addr, len, size, burst, pct_hit(70) ? 100 : 60);
    return a.read(id, addr, len, size, burst);
  endfunction

  function automatic void vt_knobs(int p, int gap, int rready, int bready);
    mdc_axi_agent a = get_agent(p);
    a.aw_gap_pct = gap;
    a.w_gap_pct  = gap;
    a.ar_gap_pct = gap;
    a.rready_pct = rready;
    a.bready_pct = bready;
  endfunction

  // Read back a region in full-width INCR bursts of 8 beats
  function automatic void vt_read_back(int p, bit [31:0] base, int bytes);
    int step = PORT_BYTES[p] * 8;
    for (int off = 0; off < bytes; off += step) void'(get_agent(p).read(6'(off / step), base + off, 7));
  endfunction

  // ==========================================================================
  // Smoke on every port
  // ==========================================================================
  task automatic vt_test_smoke();
    vt_bring_up();
    for (int p = 0; p < MDC_NUM_PORTS; p++) begin
      bit [31:0] base = 32'h0010_0000 * (p + 1);
      for (int i = 0; i < 4; i++) void'(get_agent(p).write(6'(i), base + 64 * i, 1));
    end
    vt_wait_idle(20000, "smoke writes");
    for (int p = 0; p < MDC_NUM_PORTS; p++) begin
      bit [31:0] base = 32'h0010_0000 * (p + 1);
      for (int i = 0; i < 4; i++) void'(get_agent(p).read(6'(i), base + 64 * i, 1));
      void'(get_agent(p).read(6'(9), 32'h0010_0000 * (((p + 1) % 4) + 1), 3));
    end
    vt_wait_idle(20000, "smoke reads");
    for (int p = 0; p < MDC_NUM_PORTS; p++)
      if (get_agent(p).reads_done != 5 || get_agent(p).writes_done != 4)
        vt_fail($sformatf("port %0d finished %0d reads and %0d writes", p, get_agent(p).reads_done,
                          get_agent(p).writes_done));
    vt_finish();
  endtask

  // ==========================================================================
  // Random traffic on all four ports
  // ==========================================================================
  task automatic vt_test_random(int count, int gap, int rready, int bready);
    vt_bring_up();
    for (int p = 0; p < MDC_NUM_PORTS; p++) vt_knobs(p, gap, rready, bready);
    for (int i = 0; i < count; i++)
      for (int p = 0; p < MDC_NUM_PORTS; p++)
        void'(vt_random_txn(p, pct_hit(50), 32'h0200_0000, 16384, 63, 8));
    vt_wait_idle(400000, "random traffic");
    for (int p = 0; p < MDC_NUM_PORTS; p++) vt_knobs(p, 0, 100, 100);
    for (int p = 0; p < MDC_NUM_PORTS; p++) vt_read_back(p, 32'h0200_0000 + 4096 * p, 4096);
    vt_wait_idle(100000, "read back");
    vt_finish();
  endtask

  // ==========================================================================
  // AxLOCK, AxCACHE, AxPROT and AxQOS ignored
  // ==========================================================================
  // Half the transactions are exclusive with random attributes. Each is
  // served as a normal access and answered OKAY, as the reference model
  // expects.
  task automatic vt_test_sideband();
    int locked = 0;
    vt_bring_up();
    for (int p = 0; p < MDC_NUM_PORTS; p++) get_agent(p).sideband_pct = 50;
    for (int i = 0; i < 40; i++)
      for (int p = 0; p < MDC_NUM_PORTS; p++)
        void'(vt_random_txn(p, pct_hit(50), 32'h0280_0000 + 32'h0001_0000 * p, 8192, 15, 8));
    vt_wait_idle(200000, "exclusive and attribute traffic");
    for (int p = 0; p < MDC_NUM_PORTS; p++) begin
      get_agent(p).sideband_pct = 0;
      locked += get_agent(p).locked_sent;
    end
    for (int p = 0; p < MDC_NUM_PORTS; p++) vt_read_back(p, 32'h0280_0000 + 32'h0001_0000 * p, 8192);
    vt_wait_idle(100000, "read back");
    $display("RESULT sideband: %0d transactions with AxLOCK set and random AxCACHE, AxPROT and AxQOS", locked);
    if (locked < 20) vt_fail($sformatf("only %0d exclusive transactions were sent", locked));
    if (get_ref().slverr_beats != 0 || get_ref().decerr_beats != 0)
      vt_fail($sformatf("%0d SLVERR and %0d DECERR beats on exclusive or attribute traffic", get_ref().slverr_beats,
                        get_ref().decerr_beats));
    vt_finish();
  endtask

  // ==========================================================================
  // Same-ID and cross-ID ordering on every port
  // ==========================================================================
  task automatic vt_test_order();
    mdc_axi_txn reads[$];
    mdc_axi_txn writes[$];
    vt_bring_up();
    for (int p = 0; p < MDC_NUM_PORTS; p++) begin
      bit [31:0] base = 32'h0300_0000 + 32'h10_0000 * p;
      mdc_axi_agent a = get_agent(p);

      // Writes of several IDs to one chunk take effect in AW order
      writes.delete();
      for (int i = 0; i < 12; i++) writes.push_back(a.write(6'(i % 5), base + 8 * (i % 4), 0, 3, BURST_INCR));
      for (int i = 0; i < 6; i++) writes.push_back(a.write(6'(7), base + 64 * i, 3));
      vt_wait_idle(20000, "ordered writes");
      for (int i = 1; i < writes.size(); i++)
        if (writes[i].t_resp <= writes[i-1].t_resp) vt_fail($sformatf("port %0d B out of AW order", p));

      // Same ID returns in acceptance order, long reads ahead of short ones
      reads.delete();
      for (int i = 0; i < 8; i++) reads.push_back(a.read(6'(3), base + 256 * (7 - i), 7 - i));
      for (int i = 0; i < 8; i++) reads.push_back(a.read(6'(10 + i), base + 256 * i, i));
      void'(a.read(6'(3), base, 0));
      vt_wait_idle(20000, "ordered reads");
      for (int i = 1; i < 8; i++)
        if (reads[i].t_first <= reads[i-1].t_resp)
          vt_fail($sformatf("port %0d same-ID read %0d returned before read %0d finished", p, i, i - 1));
    end
    vt_finish();
  endtask

  // ==========================================================================
  // Cross-port write-then-write and write-then-read to one chunk
  // ==========================================================================
  task automatic vt_test_xport();
    vt_bring_up();
    for (int pa = 0; pa < MDC_NUM_PORTS; pa++)
      for (int pb = 0; pb < MDC_NUM_PORTS; pb++) begin
        bit [31:0]    x = 32'h0400_0000 + 32'h1000 * (pa * 4 + pb);
        mdc_axi_txn   w1;
        mdc_axi_txn   w2;
        mdc_axi_txn   r1;
        mdc_axi_txn   r2;
        int           pc = (pb + 1) % MDC_NUM_PORTS;
        int           differ;
        if (pa == pb) continue;

        // Ordered by the B handshake
        w1 = get_agent(pa).write(6'(1), x, (32 / PORT_BYTES[pa]) - 1);
        vt_wait_txn(w1, 5000);
        w2 = get_agent(pb).write(6'(2), x, (32 / PORT_BYTES[pb]) - 1, -1, BURST_INCR, 50);
        r1 = get_agent(pb).read(6'(3), x, (32 / PORT_BYTES[pb]) - 1);
        vt_wait_txn(w2, 5000);
        r2 = get_agent(pc).read(6'(4), x, (32 / PORT_BYTES[pc]) - 1);
        vt_wait_idle(5000, "cross-port pair");

        // Concurrent writes: either order, then one final value
        w1 = get_agent(pa).write(6'(5), x + 32, (32 / PORT_BYTES[pa]) - 1);
        w2 = get_agent(pb).write(6'(6), x + 32, (32 / PORT_BYTES[pb]) - 1, -1, BURST_INCR, 70);
        vt_wait_idle(5000, "concurrent writes");
        r1 = get_agent(pa).read(6'(7), x + 32, 0, 0, BURST_INCR);
        r1 = get_agent(pa).read(6'(7), x + 32, (32 / PORT_BYTES[pa]) - 1);
        r2 = get_agent(pc).read(6'(8), x + 32, (32 / PORT_BYTES[pc]) - 1);
        vt_wait_idle(5000, "final reads");
        differ = 0;
        for (int b = 0; b < 32; b++) begin
          bit [7:0] v1 = r1.rdata[b / PORT_BYTES[pa]][8*(b%PORT_BYTES[pa])+:8];
          bit [7:0] v2 = r2.rdata[b / PORT_BYTES[pc]][8*(b%PORT_BYTES[pc])+:8];
          bit [7:0] d1 = w1.data[b / PORT_BYTES[pa]][8*(b%PORT_BYTES[pa])+:8];
          bit [7:0] d2 = w2.data[b / PORT_BYTES[pb]][8*(b%PORT_BYTES[pb])+:8];
          if (v1 != v2 && differ < 4)
            $display("  byte %08h: port %0d read %02h, port %0d read %02h, %s wrote %02h, %s wrote %02h", x + 32 + b, pa,
                     v1, pc, v2, w1.tag, d1, w2.tag, d2);
          if (v1 != v2) differ++;
        end
        if (differ != 0) begin
          $display("  %s AW %0d B %0d; %s AW %0d B %0d", w1.describe(), w1.t_addr, w1.t_resp, w2.describe(), w2.t_addr,
                   w2.t_resp);
          $display("  %s AR %0d last R %0d; %s AR %0d last R %0d", r1.describe(), r1.t_addr, r1.t_resp, r2.describe(),
                   r2.t_addr, r2.t_resp);
          vt_fail($sformatf("ports %0d and %0d see %0d different final bytes at %08h", pa, pc, differ, x + 32));
        end
      end
    vt_finish();
  endtask

  // ==========================================================================
  // Every burst type, narrow and unaligned transfers, strobes
  // ==========================================================================
  task automatic vt_test_bursts();
    int lens[] = '{0, 1, 2, 3, 7, 15, 16, 31, 63, 127, 255};
    vt_bring_up();
    for (int p = 0; p < MDC_NUM_PORTS; p++) begin
      mdc_axi_agent a = get_agent(p);
      int           wsize = $clog2(PORT_BYTES[p]);
      bit [31:0]    base = 32'h0500_0000 + 32'h0010_0000 * p;
      bit [31:0]    at = base;
      vt_knobs(p, 10, 80, 80);
      foreach (lens[i])
        for (int size = 0; size <= wsize; size++) begin
          int total = (lens[i] + 1) << size;
          void'(a.write(6'(i), at + 32'(size * 3), lens[i], size, BURST_INCR, 80));
          void'(a.read(6'(i), at, ((total + 64) >> wsize) > 255 ? 255 : ((total + 64) >> wsize), wsize, BURST_INCR));
          at += 32'((total + 127) & ~63);
        end
      for (int l = 1; l <= 15; l = 2 * l + 1)
        for (int size = 0; size <= wsize; size++) begin
          int total = (l + 1) << size;
          bit [31:0] start = at + 32'((int'($urandom_range(l)) << size));
          void'(a.write(6'(20), start, l, size, BURST_WRAP, 70));
          void'(a.read(6'(21), at, (total >> size) - 1, size, BURST_WRAP));
          void'(a.read(6'(22), start, l, size, BURST_WRAP));
          at += 32'(total + 64);
        end
      for (int l = 0; l < 16; l += 3)
        for (int size = 0; size <= wsize; size++) begin
          bit [31:0] start = at + 32'($urandom_range(31));
          void'(a.write(6'(30), start, l, size, BURST_FIXED, 90));
          void'(a.read(6'(31), start, l, size, BURST_FIXED));
          void'(a.read(6'(32), start & ~32'd31, 0, wsize, BURST_INCR));
          at += 64;
        end
    end
    vt_wait_idle(400000, "burst set");
    for (int p = 0; p < MDC_NUM_PORTS; p++) vt_knobs(p, 0, 100, 100);
    for (int p = 0; p < MDC_NUM_PORTS; p++) vt_read_back((p + 1) % 4, 32'h0500_0000 + 32'h0010_0000 * p, 8192);
    vt_wait_idle(100000, "read back");
    vt_finish();
  endtask

  // ==========================================================================
  // Protocol errors in the middle of traffic
  // ==========================================================================
  task automatic vt_test_slverr();
    bit [31:0] irq_bits;
    vt_bring_up();
    for (int p = 0; p < MDC_NUM_PORTS; p++) begin
      mdc_axi_agent a = get_agent(p);
      bit [31:0]    base = 32'h0600_0000 + 32'h0010_0000 * p;
      int           wsize = $clog2(PORT_BYTES[p]);
      for (int i = 0; i < 6; i++) begin
        void'(a.write(6'(1), base + 256 * i, 3));
        void'(a.read(6'(1), base + 256 * i, 3));
        case (i % 5)
          0: begin
            void'(a.write(6'(2), base + 256 * i, 2, wsize, BURST_WRAP));
            void'(a.read(6'(2), base + 256 * i, 4, wsize, BURST_WRAP));
          end
          1: begin
            void'(a.write(6'(2), base + 256 * i + 4, 3, 3, BURST_WRAP));
            void'(a.read(6'(2), base + 256 * i + 2, 3, 2, BURST_WRAP));
          end
          2: begin
            void'(a.write(6'(2), base + 256 * i, 1, wsize + 1, BURST_INCR));
            void'(a.read(6'(2), base + 256 * i, 1, wsize + 1, BURST_INCR));
          end
          3: begin
            void'(a.write(6'(2), base + 256 * i, 16, wsize, BURST_FIXED));
            void'(a.read(6'(2), base + 256 * i, 20, wsize, BURST_FIXED));
          end
          default: begin
            void'(a.write(6'(2), base + 256 * i, 1, wsize, 3));
            void'(a.read(6'(2), base + 256 * i, 1, wsize, 3));
          end
        endcase
        void'(a.read(6'(1), base + 256 * i, 3));
        void'(a.write(6'(3), base + 256 * i + 64, 1));
      end
    end
    vt_wait_idle(100000, "protocol errors");
    vt_reg_rd(REG_IRQ_STATUS, irq_bits);
    if (!irq_bits[IRQ_SLVERR]) vt_fail("IRQ_STATUS.SLVERR not set");
    if (get_ref().slverr_beats == 0) vt_fail("no SLVERR beat seen");
    vt_finish();
  endtask

  // ==========================================================================
  // Transactions that straddle the capacity, past the audio buffer depth
  // ==========================================================================
  task automatic vt_test_capacity();
    bit [31:0] irq_bits;
    bit [31:0] top;
    vt_cfg.amap0 = 32'h000D_0A02;
    vt_bring_up();
    top = 32'(get_ref().map.capacity());
    $display("NOTE capacity %08h with ROW_BITS 13", top);
    for (int i = 0; i < 20; i++)
      for (int p = 0; p < MDC_NUM_PORTS; p++) begin
        mdc_axi_agent a = get_agent(p);
        int           pb = PORT_BYTES[p];
        bit [31:0]    start = top - 32'(pb * (1 + (i % 6))) - 32'(32 * (p + 4 * (i % 3)));
        if (i % 2 == 0) void'(a.write(6'(i % 4), start, 15));
        void'(a.read(6'(i % 4), start, 15));
        void'(a.read(6'(4 + i % 4), top + 32'(64 * i), 1));
        if (i % 2 == 1) void'(a.write(6'(4 + i % 4), top + 32'(64 * i), 0));
        void'(a.read(6'(8), top - 32'(512 * (p + 1)), 3));
      end
    vt_wait_idle(200000, "capacity straddle");
    vt_reg_rd(REG_IRQ_STATUS, irq_bits);
    if (!irq_bits[IRQ_DECERR]) vt_fail("IRQ_STATUS.DECERR not set");
    if (get_ref().decerr_beats == 0) vt_fail("no DECERR beat seen");
    for (int p = 0; p < MDC_NUM_PORTS; p++) vt_read_back(p, top - 2048, 2048);
    vt_wait_idle(100000, "read back");
    vt_finish();
  endtask

  // ==========================================================================
  // R and B backpressure, which never blocks another port
  // ==========================================================================
  task automatic vt_test_backpressure();
    int done_before;
    vt_bring_up();
    vt_knobs(0, 0, 0, 0);
    vt_knobs(2, 0, 0, 0);
    for (int i = 0; i < 40; i++) begin
      void'(get_agent(0).read(6'(i % 8), 32'h0700_0000 + 128 * i, 7));
      void'(get_agent(0).write(6'(i % 8), 32'h0710_0000 + 128 * i, 7));
      void'(get_agent(2).read(6'(i % 8), 32'h0720_0000 + 128 * i, 7));
    end
    vt_cycles(200);
    for (int i = 0; i < 60; i++) begin
      void'(vt_random_txn(1, pct_hit(50), 32'h0730_0000, 16384, 31, 8));
      void'(vt_random_txn(3, pct_hit(50), 32'h0740_0000, 4096, 15, 4));
    end
    for (int n = 0; n < 60000 && !(get_agent(1).idle() && get_agent(3).idle()); n++) @(posedge clk);
    if (!(get_agent(1).idle() && get_agent(3).idle()))
      vt_fail("ports 1 and 3 were blocked by R and B backpressure on ports 0 and 2");
    done_before = get_agent(0).reads_done;
    $display("NOTE ports 1 and 3 done while ports 0 and 2 held, %0d port 0 reads done", done_before);
    for (int p = 0; p < MDC_NUM_PORTS; p++) vt_knobs(p, 20, 15, 10);
    for (int i = 0; i < 40; i++)
      for (int p = 0; p < MDC_NUM_PORTS; p++) void'(vt_random_txn(p, pct_hit(50), 32'h0750_0000, 8192, 31, 8));
    vt_wait_idle(400000, "backpressure traffic");
    vt_finish();
  endtask

  // ==========================================================================
  // PHY read faults: no read returns another read's data with OKAY
  // ==========================================================================
  task automatic vt_test_phy_faults();
    bit [31:0] status;
    bit [31:0] irq_bits;
    bit [31:0] count;
    int        kinds[] = '{VT_FAULT_DROP, VT_FAULT_LATE1, VT_FAULT_LATE2};
    string     names[] = '{"dropped burst", "late by one cycle", "late by two cycles"};
    vt_cfg.phy_cfg = 32'h0000_0040;
    vt_bring_up();
    for (int p = 0; p < MDC_NUM_PORTS; p++) vt_read_back(p, 32'h0900_0000, 4096);
    for (int p = 0; p < MDC_NUM_PORTS; p++)
      for (int i = 0; i < 20; i++) void'(vt_random_txn(p, 1'b1, 32'h0900_0000, 4096, 15, 4));
    vt_wait_idle(100000, "preload");
    foreach (kinds[k])
      for (int ch = 0; ch < 2; ch++) begin
        int faults_before = vt_phy_faults_done(ch);
        get_ref().allow_slverr = 1'b1;
        for (int i = 0; i < 30; i++)
          for (int p = 0; p < MDC_NUM_PORTS; p++) void'(vt_random_txn(p, pct_hit(30), 32'h0900_0000, 4096, 15, 4));
        vt_cycles(150);
        $display("NOTE injecting a %s on channel %0d at cycle %0d", names[k], ch, vt_cycle);
        vt_phy_fault(ch, kinds[k]);
        for (int n = 0; n < 5000 && vt_phy_faults_done(ch) == faults_before; n++) @(posedge clk);
        if (vt_phy_faults_done(ch) == faults_before) vt_fail("the fault found no read to act on");
        vt_wait_idle(200000, "traffic around the fault");
        vt_cycles(300);
        vt_reg_rd(REG_STATUS, status);
        vt_reg_rd(REG_IRQ_STATUS, irq_bits);
        vt_reg_rd(REG_CNT_BASE + REG_CNT_STRIDE * 12'(ch) + CNT_OOS, count);
        if (!irq_bits[IRQ_OOS_CH0+ch]) vt_fail($sformatf("IRQ_STATUS.OOS_CH%0d not set after a %s", ch, names[k]));
        if (status[STATUS_OOS_LSB+ch]) vt_fail($sformatf("STATUS.OOS[%0d] still set after recovery", ch));
        $display("NOTE channel %0d OOS counter %0d after the %s", ch, count, names[k]);
        vt_reg_wr(REG_IRQ_STATUS, irq_bits);
        get_ref().allow_slverr = 1'b0;
        for (int p = 0; p < MDC_NUM_PORTS; p++) vt_read_back(p, 32'h0900_0000, 4096);
        vt_wait_idle(100000, "clean read back");
      end
    vt_finish();
  endtask

  // ==========================================================================
  // Service bound of the scheduler policy
  // ==========================================================================
  function automatic int vt_service_bound();
    mdc_timing_set s = vt_ts[0];
    int starve = int'(vt_cfg.txq_cfg[31:16]);
    int bmax = int'(vt_cfg.sched0[29:24]);
    int t;
    t = starve + bmax * ((s.tccdl > s.ca_col) ? s.tccdl : s.ca_col) + ((s.twtrl > s.trtw) ? s.twtrl : s.trtw) +
        s.tras + ((s.trtp > s.twtp) ? s.trtp : s.twtp) + s.trppb + s.trcd + 64;
    return t;
  endfunction

  // Column command to the read-buffer write of its chunk, at the latest.
  // Beat 1 is on the pins by RDLY+RWIN+1 and is written two cycles later,
  // behind the read-data input register (Interface Specification, 4.3).
  function automatic int vt_read_latency();
    return int'(vt_ts[0].rdly + vt_ts[0].rwin) + 3;
  endfunction

  // Cross-port write-then-read under a read stream
  task automatic vt_test_xport_latency();
    int bound;
    int worst = 0;
    vt_cfg.txq_cfg = 32'h0200_2004;
    vt_bring_up();
    bound = vt_service_bound() + vt_read_latency();
    $display("NOTE bound from AR acceptance to the last R beat: T %0d plus read latency, %0d cycles",
             vt_service_bound(), bound);
    for (int i = 0; i < 400; i++) void'(get_agent(1).read(6'(i % 16), 32'h0A00_0000 + 32'(512 * (i % 64)), 15));
    vt_cycles(300);
    for (int k = 0; k < 8; k++) begin
      bit [31:0]  x = 32'h0A00_0000 + 32'h0002_0000 * (k + 1) + 32'(64 * k);
      mdc_axi_txn w = get_agent(0).write(6'(k), x, 1);
      mdc_axi_txn r;
      vt_wait_txn(w, 20000);
      r = get_agent(2 + k % 2).read(6'(k), x, (32 / PORT_BYTES[2 + k % 2]) - 1);
      vt_wait_txn(r, 20000);
      if (r.t_resp - r.t_addr > longint'(worst)) worst = int'(r.t_resp - r.t_addr);
      if (r.t_resp - r.t_addr > longint'(bound))
        vt_fail($sformatf("%s took %0d cycles, bound %0d", r.describe(), r.t_resp - r.t_addr, bound));
      if (get_agent(1).ar_q.size() < 20)
        for (int i = 0; i < 100; i++) void'(get_agent(1).read(6'(i % 16), 32'h0A00_0000 + 32'(512 * i), 15));
    end
    $display("RESULT worst write-then-read latency %0d cycles, bound %0d", worst, bound);
    vt_wait_idle(400000, "read stream");
    vt_finish();
  endtask

  // Starved audio read under a row-hit stream to the same bank
  task automatic vt_test_audio_starve();
    int             bound;
    int             worst = 0;
    mdc_addr_map    map;
    vt_cfg.txq_cfg = 32'h0200_2004;
    vt_bring_up();
    map   = get_ref().map;
    bound = vt_service_bound() + vt_read_latency();
    $display("NOTE bound from AR acceptance to the last R beat: T %0d plus read latency, %0d cycles",
             vt_service_bound(), bound);
    for (int k = 0; k < 4; k++) begin
      mdc_axi_txn r;
      for (int i = 0; i < 200; i++)
        for (int p = 0; p < 3; p++)
          void'(get_agent(p).read(6'(i % 8), 32'(map.encode(0, 4'(3), 16'(10 + k), 6'((i * 3 + p) % 64))), 0));
      vt_cycles(100);
      r = get_agent(3).read(6'(1), 32'(map.encode(0, 4'(3), 16'(200 + k), 6'(k))), 3);
      vt_wait_txn(r, 40000);
      if (r.t_resp - r.t_addr > longint'(worst)) worst = int'(r.t_resp - r.t_addr);
      if (r.t_resp - r.t_addr > longint'(bound))
        vt_fail($sformatf("audio %s took %0d cycles, bound %0d", r.describe(), r.t_resp - r.t_addr, bound));
      vt_wait_idle(200000, "row-hit stream");
    end
    $display("RESULT worst audio read latency %0d cycles, bound %0d", worst, bound);
    vt_finish();
  endtask

  // ==========================================================================
  // Elapsed count of a switch
  // ==========================================================================
  // SWITCH_CYC counts from the APB access phase that accepts the FSP_SWITCH
  // write (cycle a) to the first command on either slot after clkm_ack falls
  // at the end of the clock-manager handshake (cycle f), and reads f-a
  // (section 13.3). A test arms the monitor before a write it expects to be
  // accepted.
  bit     vt_sc_expect;
  longint vt_sc_accept = -1;
  longint vt_sc_first = -1;
  bit     vt_sc_clkm_seen;
  bit     vt_sc_swapped;

  always @(posedge clk) begin
    if (!rst_n) begin
      vt_sc_accept = -1;
      vt_sc_first  = -1;
    end else begin
      if (vt_sc_expect && apb_psel && apb_penable && apb_pready && apb_pwrite && apb_pstrb[0] && apb_pprot[0] &&
          apb_paddr[11:2] == REG_FSP_SWITCH[11:2]) begin
        vt_sc_expect    = 1'b0;
        vt_sc_accept    = vt_cycle;
        vt_sc_first     = -1;
        vt_sc_clkm_seen = 1'b0;
        vt_sc_swapped   = 1'b0;
      end
      if (vt_sc_accept >= 0 && vt_sc_first < 0) begin
        if (clkm_ack) vt_sc_clkm_seen = 1'b1;
        else if (vt_sc_clkm_seen) vt_sc_swapped = 1'b1;
        if (vt_sc_swapped && phy_cmd_valid != '0) vt_sc_first = vt_cycle;
      end
    end
  end

  // Wait for cycle f of the armed switch and compare SWITCH_CYC with f-a
  task automatic vt_sc_check(string what, int limit = 40000);
    bit [31:0] value;
    longint    expected;
    int        n;
    for (n = 0; n < limit && vt_sc_first < 0; n++) @(posedge clk);
    if (vt_sc_accept < 0 || vt_sc_first < 0) begin
      vt_fail($sformatf("%s: no command under the new set within %0d cycles, SWITCH_CYC not checked", what, limit));
      return;
    end
    vt_cycles(2);
    vt_reg_rd(REG_SWITCH_CYC, value);
    expected = vt_sc_first - vt_sc_accept;
    if (expected > 64'hFFFF) expected = 64'hFFFF;
    $display("RESULT %s: %0d cycles from the accepted write to the first command under the new set, SWITCH_CYC %0d",
             what, vt_sc_first - vt_sc_accept, value[15:0]);
    if (longint'(value[15:0]) != expected)
      vt_fail($sformatf("%s: SWITCH_CYC %0d, elapsed count %0d (section 13.3)", what, value[15:0], expected));
    if (value[31:16] != 16'h0) vt_fail($sformatf("%s: SWITCH_CYC reserved bits %04h", what, value[31:16]));
  endtask

  // ==========================================================================
  // Test registration
  // ==========================================================================
  // Every test runs from its own initial block, so that Verilator builds each
  // one as its own coroutine instead of inlining the whole suite into one.
  bit vt_go;
  bit vt_claimed;
  bit vt_done;

  `define VT_TEST(NAME, LIMIT, CALL) \
    initial begin \
      wait (vt_go); \
      if (vt_name == NAME) begin \
        vt_claimed = 1'b1; \
        if (!$test$plusargs("max_cycles=")) max_cycles = LIMIT; \
        $display("NOTE %s: cycle watchdog at %0d cycles", NAME, max_cycles); \
        CALL; \
        vt_done = 1'b1; \
      end \
    end

  `include "mdc_tests_reset.svh"
  `include "mdc_tests_perf.svh"
  `include "mdc_tests_fsp.svh"
  `include "mdc_tests_maint.svh"
  `include "mdc_tests_review.svh"
  `include "mdc_tests_soak2.svh"
  `include "mdc_tests_sign.svh"
  `include "mdc_tests_tick.svh"
  `include "mdc_tests_idle.svh"
  `include "mdc_tests_loop.svh"
  `include "mdc_tests_hang.svh"
  `include "mdc_tests_wake.svh"
  `include "mdc_tests_refrow.svh"
  `include "mdc_tests_split.svh"
  `include "mdc_tests_ubound.svh"
  `include "mdc_tests_cmd.svh"
  `include "mdc_tests_refwin.svh"
  `include "mdc_tests_chk.svh"
  `include "mdc_tests_closeout.svh"

  // ==========================================================================
  // Dispatch
  // ==========================================================================
  task automatic vt_run(string name, output bit found);
    vt_name = name;
    vt_default_cfg();
    vt_go = 1'b1;
    @(posedge clk);
    found = vt_claimed;
    if (!found) return;
    wait (vt_done);

    // Every test ends in vt_finish, which checks the models and stops the
    // run, so a test that returns here has skipped its checks.
    vt_fail("the test returned without its finish step");
    $fatal(1, "%s: no finish step", vt_name);
  endtask

  // ==========================================================================
  // Test list
  // ==========================================================================
  `VT_TEST("axi_smoke",        200000, vt_test_smoke())
  `VT_TEST("rand_init",        200000, vt_test_smoke())
  `VT_TEST("axi_random",       1500000, vt_test_random(120, 20, 70, 70))
  `VT_TEST("axi_order",        400000, vt_test_order())
  `VT_TEST("axi_sideband",     400000, vt_test_sideband())
  `VT_TEST("axi_xport",        500000, vt_test_xport())
  `VT_TEST("axi_bursts",       1500000, vt_test_bursts())
  `VT_TEST("axi_slverr",       400000, vt_test_slverr())
  `VT_TEST("axi_capacity",     500000, vt_test_capacity())
  `VT_TEST("axi_backpressure", 1500000, vt_test_backpressure())
  `VT_TEST("phy_faults",       1500000, vt_test_phy_faults())
  `VT_TEST("xport_latency",    1000000, vt_test_xport_latency())
  `VT_TEST("audio_starve",     600000, vt_test_audio_starve())
