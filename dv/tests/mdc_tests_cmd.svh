// ============================================================================
// mdc_tests_cmd.svh : command order and spacing cases
// ============================================================================

  // ==========================================================================
  // Command log with rows and mode-register addresses
  // ==========================================================================
  typedef struct {
    longint    at;
    bit [4:0]  op;
    bit [3:0]  bank;
    bit [15:0] row;
    bit [7:0]  mra;
  } vt_co_t;

  bit      vt_co_on;
  vt_co_t vt_co_log [2][$];

  always @(posedge clk) begin
    if (vt_co_on && rst_n)
      for (int ch = 0; ch < 2; ch++)
        if (phy_cmd_valid[ch]) begin
          vt_co_t c;
          c.at   = vt_cycle;
          c.op   = phy_cmd_op[5*ch+:5];
          c.bank = phy_cmd_bank[4*ch+:4];
          c.row  = phy_cmd_row[16*ch+:16];
          c.mra  = phy_cmd_mra[8*ch+:8];
          vt_co_log[ch].push_back(c);
        end
  end

  task automatic vt_co_start();
    for (int ch = 0; ch < 2; ch++) vt_co_log[ch].delete();
    @(negedge clk);
    vt_co_on = 1'b1;
  endtask

  function automatic string vt_co_text(vt_co_t c);
    if (c.op == MDC_OP_ACT)
      return $sformatf("ACT bank %0d row %0d cycle %0d", c.bank, c.row, c.at);
    if (c.op == MDC_OP_MRW || c.op == MDC_OP_MRR)
      return $sformatf("%s MR%0d cycle %0d", mdc_dev_model::op_name(c.op), c.mra, c.at);
    return $sformatf("%s bank %0d cycle %0d", mdc_dev_model::op_name(c.op), c.bank, c.at);
  endfunction

  task automatic vt_co_wait_accepted(mdc_axi_txn t, int limit, string what);
    for (int n = 0; n < limit && !t.accepted; n++) @(posedge clk);
    if (!t.accepted) begin
      vt_fail($sformatf("%s: %s not accepted within %0d cycles", what, t.describe(), limit));
      $fatal(1, "%s: read not accepted", vt_name);
    end
  endtask

  // PHY update window of channel 0 held open by the test
  task automatic vt_co_update_open(int limit);
    g_phy[0].u_phy.request_update(1000000);
    for (int n = 0; n < limit && !phy_upd_ack[0]; n++) @(posedge clk);
    if (!phy_upd_ack[0]) begin
      vt_fail($sformatf("channel 0 did not acknowledge the PHY update within %0d cycles", limit));
      $fatal(1, "%s: no update window", vt_name);
    end
  endtask

  task automatic vt_co_update_close(int limit, output longint closed);
    g_phy[0].u_phy.end_update();
    for (int n = 0; n < limit && phy_upd_ack[0]; n++) @(posedge clk);
    if (phy_upd_ack[0]) begin
      vt_fail($sformatf("channel 0 kept phy_upd_ack high %0d cycles after phy_upd_req fell", limit));
      $fatal(1, "%s: update window not closed", vt_name);
    end
    closed = vt_cycle;
  endtask

  // ==========================================================================
  // Urgent display read to a missed row heads its bank
  // ==========================================================================
  // While a PHY update holds channel 0, bank 5 has row 40 open and queues one
  // read that hits it and twelve reads of ports 0, 1 and 3 to twelve other
  // rows. Then a port 2 read to row 90 of the same bank is queued at urgency
  // 3, with URG_LEVEL 2. The urgent read is the head of its bank from the end
  // of the window (Interface Specification, section 11.1), so the first ACT
  // to bank 5 opens row 90. Only the row hit may go before it, because no
  // traffic PRE closes a row while an eligible hit is queued for it (section
  // 11.2).
  localparam bit [3:0]  VT_UH_BANK       = 4'd5;
  localparam bit [15:0] VT_UH_OPEN_ROW   = 16'd40;
  localparam bit [15:0] VT_UH_URGENT_ROW = 16'd90;
  localparam int        VT_UH_OLDER      = 12;

  task automatic vt_test_urgent_head();
    int         ports[3] = '{0, 1, 3};
    mdc_axi_txn opener;
    mdc_axi_txn hit;
    mdc_axi_txn older[$];
    mdc_axi_txn urgent;
    longint     closed;
    longint     bound;
    longint     urgent_rd = -1;
    longint     urgent_act = -1;
    int         rd_before = 0;
    int         pre_before = 0;
    int         act_seen = 0;
    int         served_before = 0;
    mdc_timing_set s;

    vt_cfg.sched1 = 32'h0000_0200;
    vt_bring_up();
    s = vt_ts[0];
    vt_co_start();

    // Open row 40 of the bank
    opener = vt_rv_read(0, 0, VT_UH_BANK, VT_UH_OPEN_ROW, 6'd0, 0);
    vt_wait_txn(opener, 5000);
    vt_cycles(20);
    if (!vt_dev(0).bank_open[VT_UH_BANK] || vt_dev(0).bank_row[VT_UH_BANK] != VT_UH_OPEN_ROW) begin
      vt_fail($sformatf("bank %0d does not hold row %0d open before the update", VT_UH_BANK, VT_UH_OPEN_ROW));
      $fatal(1, "%s: setup failed", vt_name);
    end

    // Queue the older reads and the urgent one inside the window
    vt_co_update_open(5000);
    hit = vt_rv_read(0, 0, VT_UH_BANK, VT_UH_OPEN_ROW, 6'd1, 1);
    for (int i = 0; i < VT_UH_OLDER; i++)
      older.push_back(vt_rv_read(ports[i % 3], 0, VT_UH_BANK, 16'(100 + i), 6'(2 + i), 2 + i));
    vt_co_wait_accepted(hit, 2000, "row hit");
    foreach (older[i]) vt_co_wait_accepted(older[i], 2000, "older read");
    vt_cycles(100);
    axi2_urgency = 2'd3;
    urgent = vt_rv_read(2, 0, VT_UH_BANK, VT_UH_URGENT_ROW, 6'd7, 1);
    vt_co_wait_accepted(urgent, 2000, "urgent read");
    vt_cycles(100);
    if (!phy_upd_ack[0]) vt_fail("the update window ended before the reads were queued");
    vt_co_update_close(2000, closed);
    vt_wait_idle(20000, "reads after the update window");
    axi2_urgency = 2'd0;

    // Commands to the bank from the end of the window
    foreach (vt_co_log[0][i]) begin
      vt_co_t c = vt_co_log[0][i];
      if (c.at < closed || c.bank != VT_UH_BANK) continue;
      if (c.op == MDC_OP_ACT) begin
        act_seen++;
        if (act_seen == 1) begin
          urgent_act = c.at;
          $display("RESULT urgent_head: first ACT to bank %0d after the window: %s", VT_UH_BANK, vt_co_text(c));
          if (c.row != VT_UH_URGENT_ROW)
            vt_fail($sformatf("the first ACT to bank %0d after the window opens row %0d, not row %0d of the urgent read",
                              VT_UH_BANK, c.row, VT_UH_URGENT_ROW));
        end
        continue;
      end
      if (act_seen == 0 && c.op == MDC_OP_RD) rd_before++;
      if (act_seen == 0 && c.op == MDC_OP_PRE) pre_before++;
      if (act_seen == 1 && c.op == MDC_OP_RD && urgent_rd < 0) urgent_rd = c.at;
    end
    foreach (older[i]) if (older[i].t_resp < urgent.t_resp) served_before++;
    bound = closed + 64 + longint'(s.trtp) + longint'(s.trppb) + longint'(s.trcd);
    $display("RESULT urgent_head: window closed at cycle %0d, %0d RD and %0d PRE to the bank before its first ACT, urgent RD at cycle %0d, bound %0d",
             closed, rd_before, pre_before, urgent_rd, bound);
    $display("RESULT urgent_head: %0d of the %0d older row misses completed before the urgent read", served_before,
             VT_UH_OLDER);
    if (rd_before > 1)
      vt_fail($sformatf("%0d column commands to the open row before the urgent read's ACT, at most 1 allowed", rd_before));
    if (pre_before > 1) vt_fail($sformatf("%0d PRE to the bank before the urgent read's ACT", pre_before));
    if (urgent_rd < 0) vt_fail("no RD followed the first ACT to the bank");
    else if (urgent_rd > bound)
      vt_fail($sformatf("urgent RD at cycle %0d, %0d cycles after the window, bound %0d", urgent_rd, urgent_rd - closed,
                        bound - closed));
    if (served_before != 0)
      vt_fail($sformatf("%0d older row misses of the bank completed before the urgent read", served_before));
    vt_finish();
  endtask

  // ==========================================================================
  // RD and MRR with a read window of one cycle
  // ==========================================================================
  // RWIN 0 and CACOL 1, with MR4 polled every two ticks under a read stream.
  // An MRR that becomes ready just after an RD is held by the read spacing,
  // which is max(RWIN+1, 2) cycles because a burst takes two cycles of
  // phy_rd_data (Interface Specification, sections 4.3 and 5.3). The PHY
  // model returns every burst at the start of its window, so bursts of
  // commands one cycle apart would share a cycle. The case counts each MRR
  // issued within two cycles of an RD.
  localparam bit [31:0] VT_RM_BASE = 32'h0C00_0000;
  localparam bit [31:0] VT_RM_REF1 = 32'h000E_0002;
  localparam int        VT_RM_CASES_MIN = 8;

  task automatic vt_test_rd_mrr_rwin0();
    bit [31:0] status;
    bit [31:0] irq_bits;
    bit [31:0] temp;
    int        cases = 0;
    int        adjacent = 0;
    int        mrr = 0;
    vt_ts[0].rwin   = 0;
    vt_ts[0].ca_col = 1;
    vt_cfg.ctrl     = '0;
    vt_bring_up();
    vt_phy_offset(0);
    vt_reg_wr(REG_REF1, VT_RM_REF1);
    for (int ch = 0; ch < 2; ch++) begin
      vt_dev(ch).mr4_en = 1'b1;
      vt_dev(ch).start_refresh_check($time, 1'b0, int'(vt_cfg.ref0[3:0]), int'(vt_cfg.ref0[7:4]));
    end
    vt_cfg.ctrl = 32'd1 << CTRL_REF_EN;
    vt_rv_ctrl('0);
    vt_co_start();

    // Data to read back
    for (int i = 0; i < 32; i++) void'(get_agent(1).write(6'(i % 8), VT_RM_BASE + 32'(512 * i), 15));
    vt_wait_idle(40000, "writes");

    // Sequential reads on the NPU port and random reads on the others
    for (int round = 0; round < 4; round++) begin
      for (int i = 0; i < 32; i++) void'(get_agent(1).read(6'(i % 8), VT_RM_BASE + 32'(512 * i), 15));
      for (int i = 0; i < 24; i++)
        for (int p = 0; p < MDC_NUM_PORTS; p++)
          if (p != 1) void'(vt_random_txn(p, 1'b0, VT_RM_BASE, 16384, 15, 8));
      vt_wait_idle(100000, "read stream");
    end

    for (int ch = 0; ch < 2; ch++) begin
      longint last_rd = -1000;
      foreach (vt_co_log[ch][i]) begin
        vt_co_t c = vt_co_log[ch][i];
        if (c.op == MDC_OP_RD) last_rd = c.at;
        if (c.op != MDC_OP_MRR) continue;
        mrr++;
        if (c.at - last_rd <= 2) cases++;
        if (c.at - last_rd <= 1) adjacent++;
      end
    end
    vt_reg_rd(REG_STATUS, status);
    vt_reg_rd(REG_IRQ_STATUS, irq_bits);
    vt_reg_rd(REG_TEMP_STATUS, temp);
    $display("RESULT rd_mrr_rwin0: %0d MRR, %0d within two cycles of an RD, %0d one cycle after an RD", mrr, cases,
             adjacent);
    if (cases < VT_RM_CASES_MIN)
      vt_fail($sformatf("only %0d MRR within two cycles of an RD, %0d required", cases, VT_RM_CASES_MIN));
    if (irq_bits[IRQ_OOS_CH0] || irq_bits[IRQ_OOS_CH1] || status[STATUS_OOS_LSB+:2] != 2'b00)
      vt_fail($sformatf("out-of-step recovery ran (IRQ_STATUS %08h, STATUS %08h)", irq_bits, status));
    if (get_ref().slverr_beats != 0) vt_fail($sformatf("%0d SLVERR beats", get_ref().slverr_beats));
    for (int ch = 0; ch < 2; ch++)
      if (temp[3*ch+:3] != vt_dev(ch).mr4_value[2:0])
        vt_fail($sformatf("channel %0d TEMP_STATUS code %0d, MR4 holds %0d", ch, temp[3*ch+:3],
                          vt_dev(ch).mr4_value[2:0]));
    vt_finish();
  endtask

  // ==========================================================================
  // First MRW of a switch after a PRE
  // ==========================================================================
  // With tRPpb at 60 cycles and tRPab at 4 in both sets, a PRE in the cycles
  // before the switch PREA holds the first MRW longer than the PREA does
  // (Interface Specification, section 5.3, and section 13.1, step 7). Random
  // traffic runs under per-bank refresh and the open page policy between
  // switches. Before each switch the traffic drains and the idle channels
  // pull refreshes in to -PULLIN, so that no headroom refresh is paid before
  // the switch PREA (section 12.4). A read then opens a row of one bank on
  // both channels, and a read to another row of that bank needs a PRE. The
  // switch is written in the cycle after the first such PRE on either
  // channel. Nothing is in flight then, so the switch PREA follows within a
  // few cycles, and the ACT of the second read waits for the switch. The
  // first MRW of every channel must wait tRPpb of every PRE before it and go
  // out on its first legal cycle. The case counts first MRWs bound by a PRE
  // rather than the PREA.
  localparam int VT_MP_SWITCHES  = 6;
  localparam int VT_MP_TRPPB     = 60;
  localparam int VT_MP_TRPAB     = 4;
  localparam int VT_MP_CASES_MIN = 3;

  task automatic vt_test_mrw_after_pre();
    int cases = 0;
    int checked = 0;
    int pullin = int'(vt_cfg.ref0[7:4]);
    for (int sp = 0; sp < 2; sp++) begin
      vt_ts[sp].trppb   = VT_MP_TRPPB;
      vt_ts[sp].trpab   = VT_MP_TRPAB;
      vt_ts[sp].trc     = vt_ts[sp].tras + vt_ts[sp].trppb;
      vt_ts[sp].trdaact = vt_ts[sp].trtp + vt_ts[sp].trppb;
      vt_ts[sp].twraact = vt_ts[sp].twtp + vt_ts[sp].trppb;
    end
    vt_cfg.ctrl   = '0;
    vt_cfg.sched1 = 32'h0000_0200;
    vt_fw_start(vt_fw_bit(CTRL_REF_EN) | vt_fw_bit(CTRL_REF_PB));
    vt_rv_start();
    vt_co_start();
    for (int k = 0; k < VT_MP_SWITCHES; k++) begin
      int          target = (k % 2 == 0) ? 1 : 0;
      int          n = vt_fw_count;
      bit          found = 1'b0;
      bit [3:0]    bank = 4'($urandom_range(15));
      mdc_addr_map map = get_ref().map;
      vt_fw_traffic_start();
      vt_cycles(1000);
      vt_fw_traffic_stop();
      vt_wait_idle(100000, "traffic before the switch");
      for (int w = 0; w < 20000 && (vt_mt_debt(0) > -pullin || vt_mt_debt(1) > -pullin); w++) @(posedge clk);
      for (int ch = 0; ch < 2; ch++)
        void'(get_agent(ch).read(6'(k), 32'(map.encode(ch, bank, 16'(200 + 2 * k), 6'($urandom_range(63)))), 0));
      vt_wait_idle(20000, "row opening read");
      for (int ch = 0; ch < 2; ch++)
        void'(get_agent(ch).read(6'(k), 32'(map.encode(ch, bank, 16'(201 + 2 * k), 6'($urandom_range(63)))), 0));
      for (int w = 0; w < 20000 && !found; w++) begin
        @(negedge clk);
        for (int ch = 0; ch < 2; ch++)
          if (vt_co_log[ch].size() > 0 && vt_co_log[ch][$].op == MDC_OP_PRE && vt_co_log[ch][$].at == vt_cycle - 1)
            found = 1'b1;
      end
      if (!found) begin
        vt_fail($sformatf("switch %0d: no PRE within 20000 cycles", n));
        $fatal(1, "%s: no PRE to start the switch on", vt_name);
      end
      vt_fw_switch(target);
      vt_cycles(20);

      for (int ch = 0; ch < 2; ch++) begin
        int     mrw = -1;
        int     prea = -1;
        int     pre = -1;
        longint pre_need = -1;
        longint prea_need;
        longint late;
        foreach (vt_rv_log[ch][i])
          if (vt_rv_log[ch][i].at >= vt_fw_accept[n] && vt_rv_log[ch][i].op == MDC_OP_MRW) begin
            mrw = i;
            break;
          end
        if (mrw < 0) begin
          vt_fail($sformatf("switch %0d channel %0d: no MRW after the request", n, ch));
          continue;
        end
        for (int i = mrw - 1; i >= 0 && vt_rv_log[ch][i].at + 255 >= vt_rv_log[ch][mrw].at; i--) begin
          if (vt_rv_log[ch][i].op == MDC_OP_PREA && prea < 0) prea = i;
          if (vt_rv_log[ch][i].op == MDC_OP_PRE && vt_rv_log[ch][i].at + longint'(VT_MP_TRPPB) > pre_need) begin
            pre      = i;
            pre_need = vt_rv_log[ch][i].at + longint'(VT_MP_TRPPB);
          end
        end
        if (prea < 0) begin
          vt_fail($sformatf("switch %0d channel %0d: no PREA before the first MRW", n, ch));
          continue;
        end
        checked++;
        prea_need = vt_rv_log[ch][prea].at + longint'(VT_MP_TRPAB);
        late      = vt_rv_late(ch, mrw);
        $display("RESULT mrw_after_pre switch %0d: %s; PREA at %0d, last binding PRE at %0d%s", n,
                 vt_rv_text(ch, mrw), vt_rv_log[ch][prea].at, (pre < 0) ? -1 : vt_rv_log[ch][pre].at,
                 (pre_need > prea_need) ? ", bound by the PRE" : "");
        if (pre_need > prea_need) cases++;
        if (pre >= 0 && vt_rv_log[ch][mrw].at < pre_need)
          vt_fail($sformatf("switch %0d channel %0d: first MRW at cycle %0d, %0d cycles after the PRE at %0d, tRPpb %0d",
                            n, ch, vt_rv_log[ch][mrw].at, vt_rv_log[ch][mrw].at - vt_rv_log[ch][pre].at,
                            vt_rv_log[ch][pre].at, VT_MP_TRPPB));
        if (late != 0) vt_fail($sformatf("switch %0d: %s, %0d cycles late", n, vt_rv_text(ch, mrw), late));
      end
    end

    vt_fw_traffic_stop();
    vt_wait_idle(200000, "traffic after the switches");
    $display("RESULT mrw_after_pre: %0d first MRWs checked, %0d bound by a PRE", checked, cases);
    if (cases < VT_MP_CASES_MIN)
      vt_fail($sformatf("only %0d first MRWs were bound by a PRE, %0d required", cases, VT_MP_CASES_MIN));
    vt_fw_summary(VT_MP_SWITCHES);
    vt_finish();
  endtask

  // ==========================================================================
  // Test list
  // ==========================================================================
  `VT_TEST("urgent_head",   200000, vt_test_urgent_head())
  `VT_TEST("rd_mrr_rwin0",  400000, vt_test_rd_mrr_rwin0())
  `VT_TEST("mrw_after_pre", 400000, vt_test_mrw_after_pre())
