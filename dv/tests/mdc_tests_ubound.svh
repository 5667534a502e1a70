// ============================================================================
// mdc_tests_ubound.svh : service bound under spaced writes
// ============================================================================

  // ==========================================================================
  // Row cycle of the service bound
  // ==========================================================================
  function automatic int vt_ub_larger(int a, int b);
    return (a > b) ? a : b;
  endfunction

  function automatic int vt_ub_row_cycle();
    mdc_timing_set s = vt_ts[0];
    int            batch_max = int'(vt_cfg.sched0[SCHED_BATCH_MAX_LSB+:SCHED_CNT_W]);
    return batch_max * vt_ub_larger(int'(s.tccdl), int'(s.ca_col)) + vt_ub_larger(int'(s.twtrl), int'(s.trtw)) +
           int'(s.tras) + vt_ub_larger(int'(s.trtp), int'(s.twtp)) + int'(s.trppb) + int'(s.trcd);
  endfunction

  // ==========================================================================
  // Channel 0 monitor
  // ==========================================================================
  // Sampled between edges, so the slot command and the insertion of the
  // cycle are both settled
  bit        vt_ub_on;
  bit [15:0] vt_ub_row;
  bit [ 5:0] vt_ub_col;
  longint    vt_ub_rd_ins;
  longint    vt_ub_rd_slot;
  longint    vt_ub_wr_ins   [$];
  longint    vt_ub_wr_slot  [$];

  always @(negedge clk) begin
    if (vt_ub_on) begin
      if (u_dut.g_ch[0].u_chan.ins_valid) begin
        if (u_dut.g_ch[0].u_chan.ins_write) vt_ub_wr_ins.push_back(vt_cycle);
        else if (u_dut.g_ch[0].u_chan.ins_bank == 4'd0 && u_dut.g_ch[0].u_chan.ins_row == vt_ub_row &&
                 u_dut.g_ch[0].u_chan.ins_col == vt_ub_col)
          vt_ub_rd_ins = vt_cycle;
      end
      if (phy_cmd_valid[0]) begin
        if (phy_cmd_op[4:0] == MDC_OP_WR || phy_cmd_op[4:0] == MDC_OP_MWR) vt_ub_wr_slot.push_back(vt_cycle);
        if (phy_cmd_op[4:0] == MDC_OP_RD && phy_cmd_bank[3:0] == 4'd0) vt_ub_rd_slot = vt_cycle;
      end
    end
  end

  // ==========================================================================
  // One round
  // ==========================================================================
  // A read of bank 0 is queued right behind the first of a train of
  // single-chunk writes, which arrive through port 0 at a fixed spacing. Both
  // rows are open and stay open, so the read is a row hit and waits only for
  // the write-to-read spacing of the last write before it. Its wait is taken
  // from the cycle it passes STARVE, when it is the oldest starved entry of
  // its bank, to its RD.
  typedef struct {
    int     wait_cycles;
    int     age;
    int     writes_in_wait;
    int     gap_min;
    int     gap_max;
    bit     starved;
  } vt_ub_result_t;

  task automatic vt_ub_round(int write_bank, int spacing, int writes, bit [15:0] row, output vt_ub_result_t res);
    mdc_addr_map map;
    int          starve;
    longint      start;
    longint      starve_at;
    longint      prev;
    mdc_axi_txn  rd;

    // Locals are set here, because every round calls the task anew
    map           = get_ref().map;
    starve        = int'(vt_cfg.txq_cfg[TXQ_STARVE_LSB+:TXQ_STARVE_W]);
    prev          = -1;
    rd            = null;
    vt_ub_row     = row;
    vt_ub_col     = 6'(writes % 64);
    vt_ub_rd_ins  = -1;
    vt_ub_rd_slot = -1;
    vt_ub_wr_ins.delete();
    vt_ub_wr_slot.delete();
    vt_ub_on = 1'b1;

    // Train from its first write on, and the read once the first write is
    // queued
    start = vt_cycle;
    for (int k = 0; k < writes || rd == null; ) begin
      if (k < writes && vt_cycle >= start + longint'(k * spacing)) begin
        void'(get_agent(0).write(6'(k % 16), 32'(map.encode(0, 4'(write_bank), row, 6'(k % 64))), 1));
        k++;
      end
      if (rd == null && vt_ub_wr_ins.size() != 0)
        rd = get_agent(3).read(6'(1), 32'(map.encode(0, 4'd0, row, vt_ub_col)), 3);
      if (vt_cycle > start + 20000) begin
        vt_fail("write train or read not started");
        $fatal(1, "%s: round did not start", vt_name);
      end
      @(posedge clk);
    end
    vt_wait_txn(rd, 20000);
    vt_wait_idle(20000, "write train");
    vt_cycles(40);
    vt_ub_on = 1'b0;

    res = '{default: 0};
    if (vt_ub_rd_ins < 0 || vt_ub_rd_slot < 0) begin
      vt_fail($sformatf("bank 0 read not seen on channel 0 (queued %0d, RD %0d)", vt_ub_rd_ins, vt_ub_rd_slot));
      return;
    end
    if (vt_ub_wr_ins.size() != writes || vt_ub_wr_slot.size() != writes)
      vt_fail($sformatf("%0d writes sent, %0d queued and %0d WR seen on channel 0", writes, vt_ub_wr_ins.size(),
                        vt_ub_wr_slot.size()));

    // The entry is in the queue from the cycle after its insertion
    starve_at       = vt_ub_rd_ins + 1 + longint'(starve);
    res.starved     = vt_ub_rd_slot >= starve_at;
    res.wait_cycles = int'(vt_ub_rd_slot - starve_at);
    res.age         = int'(vt_ub_rd_slot - vt_ub_rd_ins - 1);
    res.gap_min     = 1 << 30;
    foreach (vt_ub_wr_slot[i]) begin
      if (vt_ub_wr_slot[i] > starve_at && vt_ub_wr_slot[i] < vt_ub_rd_slot) res.writes_in_wait++;
      if (vt_ub_wr_slot[i] < vt_ub_rd_slot && prev >= 0) begin
        if (int'(vt_ub_wr_slot[i] - prev) < res.gap_min) res.gap_min = int'(vt_ub_wr_slot[i] - prev);
        if (int'(vt_ub_wr_slot[i] - prev) > res.gap_max) res.gap_max = int'(vt_ub_wr_slot[i] - prev);
      end
      if (vt_ub_wr_slot[i] < vt_ub_rd_slot) prev = vt_ub_wr_slot[i];
    end
    if (res.gap_min == (1 << 30)) res.gap_min = 0;
  endtask

  // ==========================================================================
  // Write trains spaced around tWTR_L
  // ==========================================================================
  // Two programmings turn the direction to write for each write of the
  // train. With BATCH_MIN 0, WR_HI 1 and WR_LO 0 the read batch ends as soon
  // as a write is queued. With STARVE 1 every write passes its limit before
  // the read is legal again, which ends the read batch and bars the RD until
  // the write has issued (section 11.3). Each programming is swept over write
  // spacings around tWTR_L to a bank of the read's group and around tWTR_S to
  // a bank of another group, with trains of BATCH_MAX + 1, 3 * BATCH_MAX and
  // 6 * BATCH_MAX writes. Every wait is checked against U and every age
  // against T.
  typedef struct {
    string     name;
    bit [31:0] txq_cfg;
    bit [31:0] sched0;
  } vt_ub_prog_t;

  task automatic vt_test_ubound_wtr();
    vt_ub_prog_t   progs[2];
    mdc_timing_set s;
    int            worst = -1;
    string         worst_text;

    progs[0] = '{"turn on every write", {16'd8, 8'h20, 8'h04}, {2'd0, 6'd8, 2'd0, 6'd0, 2'd0, 6'd0, 2'd0, 6'd1}};
    progs[1] = '{"every write starved", {16'd1, 8'h20, 8'h04}, {2'd0, 6'd8, 2'd0, 6'd4, 2'd0, 6'd2, 2'd0, 6'd16}};
    vt_cfg.sched1  = 32'h0000_0200;
    vt_cfg.txq_cfg = progs[0].txq_cfg;
    vt_cfg.sched0  = progs[0].sched0;
    vt_bring_up();
    s = vt_ts[0];

    // Row 0 of banks 0, 1 and 4 opened first
    void'(get_agent(0).write(6'(0), 32'(get_ref().map.encode(0, 4'd0, 16'd0, 6'd63)), 1));
    void'(get_agent(0).write(6'(1), 32'(get_ref().map.encode(0, 4'd1, 16'd0, 6'd63)), 1));
    void'(get_agent(0).write(6'(4), 32'(get_ref().map.encode(0, 4'd4, 16'd0, 6'd63)), 1));
    vt_wait_idle(20000, "row opening writes");

    foreach (progs[p]) begin
      int batch_max;
      int u;
      int t;
      vt_cfg.txq_cfg = progs[p].txq_cfg;
      vt_cfg.sched0  = progs[p].sched0;
      vt_reg_wr(REG_TXQ_CFG, vt_cfg.txq_cfg);
      vt_reg_wr(REG_SCHED0, vt_cfg.sched0);
      vt_cycles(20);
      batch_max = int'(vt_cfg.sched0[SCHED_BATCH_MAX_LSB+:SCHED_CNT_W]);
      u         = vt_ub_row_cycle();
      t         = int'(vt_cfg.txq_cfg[TXQ_STARVE_LSB+:TXQ_STARVE_W]) + u + 64;
      $display("NOTE ubound_wtr %s: TXQ_CFG %08h SCHED0 %08h, tWTR_L %0d, tWTR_S %0d, tCCD_L %0d, U %0d, T %0d",
               progs[p].name, vt_cfg.txq_cfg, vt_cfg.sched0, s.twtrl, s.twtrs, s.tccdl, u, t);

      for (int g = 0; g < 2; g++) begin
        int wtr;
        wtr = (g == 0) ? int'(s.twtrl) : int'(s.twtrs);
        for (int spacing = wtr - 3; spacing <= wtr + 2; spacing++) begin
          for (int len = 0; len < 3; len++) begin
            vt_ub_result_t res;
            int            writes;
            string         text;
            writes = (len == 0) ? batch_max + 1 : 3 * len * batch_max;
            vt_ub_round((g == 0) ? 1 : 4, spacing, writes, 16'd0, res);
            text = $sformatf("%s, writes to bank %0d every %0d cycles (tWTR %0d), %0d writes: wait %0d after STARVE with %0d WR inside (WR gaps %0d to %0d), age %0d",
                             progs[p].name, (g == 0) ? 1 : 4, spacing, wtr, writes, res.wait_cycles,
                             res.writes_in_wait, res.gap_min, res.gap_max, res.age);
            $display("RESULT ubound_wtr %s, U %0d, T %0d", text, u, t);
            if (spacing < wtr && g == 0 && !res.starved)
              vt_fail($sformatf("%s: the read issued before it passed STARVE, case not built", text));
            if (res.starved && res.wait_cycles > u)
              vt_fail($sformatf("%s: wait exceeds the row cycle U %0d (section 11.6)", text, u));
            if (res.age > t) vt_fail($sformatf("%s: age exceeds the service bound T %0d (section 11.6)", text, t));
            if (res.starved && res.wait_cycles > worst) begin
              worst      = res.wait_cycles;
              worst_text = $sformatf("%s, U %0d", text, u);
            end
          end
        end
      end
    end
    $display("RESULT ubound_wtr worst: %s", worst_text);
    vt_finish();
  endtask

  `VT_TEST("ubound_wtr", 400000, vt_test_ubound_wtr())

  // ==========================================================================
  // Older reads of other banks holding the direction against a write
  // ==========================================================================
  // Reads of channel 0 to banks 0 and 7, each to a row of its own, are queued
  // together through ports 1 and 2. Once the last of them has passed STARVE,
  // a lone write to bank 10 is queued through port 0. Until the last of the
  // older reads has issued, the oldest starved entry of the channel is a read,
  // which holds the read direction against the write (section 11.3), and the
  // reads are row misses served on two banks. No entry of bank 10 is older
  // than the write, so a wait past STARVE + U + 64 is allowed only through
  // the term k of section 11.6, which counts the older entries of the other
  // direction on the other banks. Each round checks that the case is built
  // (the write waits longer than that), takes k from the column commands it
  // sees and checks the write's age against T, and every read's age against
  // its own T, with k the older reads of its bank. Maintenance is off, so w
  // and W are 0. Ages run from the cycle after insertion to the command on
  // the PHY interface, so they include the cycles between the slot and the
  // PHY, and k counts the reads whose RD is on the PHY after the cycle the
  // write reached STARVE. The progress checker bound into each channel checks
  // the same chunks against the bound from its own count.
  bit     vt_ux_on;
  longint vt_ux_ins [bit [10:0]];
  longint vt_ux_col [bit [10:0]];

  always @(negedge clk)
    if (vt_ux_on) begin
      if (u_dut.g_ch[0].u_chan.ins_valid)
        vt_ux_ins[{u_dut.g_ch[0].u_chan.ins_write, u_dut.g_ch[0].u_chan.ins_bank, u_dut.g_ch[0].u_chan.ins_col}] =
            vt_cycle;
      if (phy_cmd_valid[0] && mdc_dev_model::is_col(phy_cmd_op[4:0]))
        vt_ux_col[{mdc_dev_model::is_wr(phy_cmd_op[4:0]), phy_cmd_bank[3:0], phy_cmd_col[5:0]}] = vt_cycle;
    end

  function automatic bit [10:0] vt_ux_key(bit write, int bank, int col);
    return {write, 4'(bank), 6'(col)};
  endfunction

  task automatic vt_test_ubound_other_dir();
    int          starves [2] = '{64, 170};
    int          counts  [2] = '{24, 36};
    int          u;
    mdc_addr_map map;

    vt_cfg.txq_cfg = {16'(starves[0]), 8'h20, 8'h04};
    vt_cfg.sched0  = 32'h0305_0A0E;
    vt_cfg.sched1  = 32'h0000_0200;
    vt_bring_up();
    map = get_ref().map;
    u   = vt_ub_row_cycle();

    for (int r = 0; r < 2; r++) begin
      int         starve = starves[r];
      int         reads  = counts[r];
      int         wcol   = r;
      longint     last_ins = -1;
      longint     w_ins;
      longint     w_col;
      longint     w_starve_at;
      int         age;
      int         k = 0;
      int         rd_after = 0;
      int         t;
      mdc_axi_txn w;
      bit [10:0]  wkey = vt_ux_key(1'b1, 10, wcol);

      vt_cfg.txq_cfg = {16'(starve), 8'h20, 8'h04};
      vt_reg_wr(REG_TXQ_CFG, vt_cfg.txq_cfg);
      vt_cycles(20);
      vt_ux_ins.delete();
      vt_ux_col.delete();
      vt_ux_on = 1'b1;

      // Reads: even ones to bank 0 through port 1, odd ones to bank 7 through
      // port 2, column i / 2 and a row of their own
      for (int i = 0; i < reads; i++) begin
        int p = 1 + i % 2;
        void'(get_agent(p).read(6'((i / 2) % 16),
                                32'(map.encode(0, (i % 2 == 0) ? 4'd0 : 4'd7, 16'(1000 * (r + 1) + i), 6'(i / 2))),
                                32 / PORT_BYTES[p] - 1));
      end
      for (int n = 0; n < 20000 && vt_ux_ins.size() < reads; n++) @(posedge clk);
      if (vt_ux_ins.size() != reads) begin
        vt_fail($sformatf("round %0d: %0d of %0d reads queued on channel 0", r, vt_ux_ins.size(), reads));
        break;
      end
      foreach (vt_ux_ins[key]) if (vt_ux_ins[key] > last_ins) last_ins = vt_ux_ins[key];

      // The write once every read has passed STARVE
      while (vt_cycle < last_ins + 1 + longint'(starve) + 8) @(posedge clk);
      w = get_agent(0).write(6'(r), 32'(map.encode(0, 4'd10, 16'(3000 + r), 6'(wcol))), 32 / PORT_BYTES[0] - 1);
      vt_wait_txn(w, 20000);
      vt_wait_idle(20000, "reads");
      vt_cycles(40);
      vt_ux_on = 1'b0;

      if (!vt_ux_ins.exists(wkey) || !vt_ux_col.exists(wkey)) begin
        vt_fail($sformatf("round %0d: the write to bank 10 was not seen queued and issued on channel 0", r));
        continue;
      end
      w_ins       = vt_ux_ins[wkey];
      w_col       = vt_ux_col[wkey];
      w_starve_at = w_ins + 1 + longint'(starve);
      age         = int'(w_col - w_ins - 1);

      // Each read against its own bound, and the older reads of the write
      for (int i = 0; i < reads; i++) begin
        bit [10:0] key = vt_ux_key(1'b0, (i % 2 == 0) ? 0 : 7, i / 2);
        longint    starve_at;
        int        kr = 0;
        int        tr;
        if (!vt_ux_ins.exists(key) || !vt_ux_col.exists(key)) begin
          vt_fail($sformatf("round %0d: read %0d was not seen queued and issued on channel 0", r, i));
          continue;
        end
        starve_at = vt_ux_ins[key] + 1 + longint'(starve);
        for (int j = 0; j < reads; j++) begin
          bit [10:0] other = vt_ux_key(1'b0, (j % 2 == 0) ? 0 : 7, j / 2);
          if (j % 2 == i % 2 && vt_ux_ins.exists(other) && vt_ux_col.exists(other) &&
              vt_ux_ins[other] < vt_ux_ins[key] && vt_ux_col[other] > starve_at)
            kr++;
        end
        tr = starve + (1 + kr) * u + 64;
        if (vt_ux_col[key] - vt_ux_ins[key] - 1 > longint'(tr))
          vt_fail($sformatf("round %0d: read %0d to bank %0d waited %0d cycles, bound T %0d (k %0d, section 11.6)", r,
                            i, (i % 2 == 0) ? 0 : 7, vt_ux_col[key] - vt_ux_ins[key] - 1, tr, kr));
        if (vt_ux_ins[key] < w_ins && vt_ux_col[key] > w_starve_at) k++;
        if (vt_ux_col[key] > w_starve_at && vt_ux_col[key] < w_col) rd_after++;
      end

      t = starve + (1 + k) * u + 64;
      $display("RESULT ubound_other_dir round %0d: STARVE %0d, U %0d, %0d reads to banks 0 and 7, write to bank 10 queued at cycle %0d, WR at cycle %0d, age %0d, %0d RD between its STARVE and its WR, k %0d, T %0d, bound without the other banks %0d",
               r, starve, u, reads, w_ins, w_col, age, rd_after, k, t, starve + u + 64);
      if (age <= starve + u + 64)
        vt_fail($sformatf("round %0d: the write waited %0d cycles, within STARVE + U + 64 = %0d, case not built", r,
                          age, starve + u + 64));
      if (age > t)
        vt_fail($sformatf("round %0d: the write waited %0d cycles, bound T %0d (k %0d, section 11.6)", r, age, t, k));
    end
    vt_finish();
  endtask

  `VT_TEST("ubound_other_dir", 200000, vt_test_ubound_other_dir())
