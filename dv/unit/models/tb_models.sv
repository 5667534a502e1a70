// ============================================================================
// tb_models.sv : self-test of the device, PHY and clock-manager models
// ============================================================================

module tb_models;

  import mdc_dv_pkg::*;

  // ==========================================================================
  // Signals
  // ==========================================================================
  logic         clk;
  logic         rst_n;
  logic         cmd_valid;
  logic [  4:0] cmd_op;
  logic [  3:0] cmd_bank;
  logic [ 15:0] cmd_row;
  logic [  5:0] cmd_col;
  logic         cmd_ap;
  logic [  7:0] cmd_mra;
  logic [  7:0] cmd_mrop;
  logic         wr_valid;
  logic [127:0] wr_data;
  logic [ 15:0] wr_mask;
  logic         rd_valid;
  logic [127:0] rd_data;
  logic         freq_req;
  logic [  1:0] freq_fsp;
  logic         freq_ack;
  logic         upd_req;
  logic         upd_ack;
  logic         train_req;
  logic         train_start;
  logic         train_done;
  logic         clkm_req;
  logic [  1:0] clkm_fsp;
  logic         clkm_ack;

  // ==========================================================================
  // Models under test
  // ==========================================================================
  mdc_clkm_model u_clkm (
      .clk        (clk),
      .model_rst_n(rst_n),
      .rst_n      (rst_n),
      .clkm_req(clkm_req),
      .clkm_fsp(clkm_fsp),
      .clkm_ack(clkm_ack)
  );

  mdc_phy_model #(
      .CH(0)
  ) u_phy (
      .clk            (clk),
      .model_rst_n    (rst_n),
      .rst_n          (rst_n),
      .phy_cmd_valid  (cmd_valid),
      .phy_cmd_op     (cmd_op),
      .phy_cmd_bank   (cmd_bank),
      .phy_cmd_row    (cmd_row),
      .phy_cmd_col    (cmd_col),
      .phy_cmd_ap     (cmd_ap),
      .phy_cmd_mra    (cmd_mra),
      .phy_cmd_mrop   (cmd_mrop),
      .phy_wr_valid   (wr_valid),
      .phy_wr_data    (wr_data),
      .phy_wr_mask    (wr_mask),
      .phy_rd_valid   (rd_valid),
      .phy_rd_data    (rd_data),
      .phy_freq_req   (freq_req),
      .phy_freq_fsp   (freq_fsp),
      .phy_freq_ack   (freq_ack),
      .phy_upd_req    (upd_req),
      .phy_upd_ack    (upd_ack),
      .phy_train_req  (train_req),
      .phy_train_start(train_start),
      .phy_train_done (train_done),
      .phy_init_req   (1'b0),
      .phy_init_ack   (),
      .clkm_req       (clkm_req),
      .clkm_ack       (clkm_ack)
  );

  // ==========================================================================
  // Controller side of the test
  // ==========================================================================
  typedef struct {
    bit [4:0]  op;
    bit [3:0]  bank;
    bit [15:0] row;
    bit [5:0]  col;
    bit        ap;
    bit [7:0]  mra;
    bit [7:0]  mrop;
    int        gap;
  } cmd_t;

  typedef cmd_t cmd_t_q[$];

  typedef struct {
    bit         valid;
    bit [127:0] data;
    bit [15:0]  mask;
  } beat_t;

  typedef struct {
    longint     cycle;
    bit         mrr;
    bit [255:0] data;
    int         fault;
  } exp_read_t;

  localparam int WR_FAULT_NONE = 0;
  localparam int WR_FAULT_DROP_BEAT1 = 1;
  localparam int WR_FAULT_LATE = 2;
  localparam int WR_FAULT_MASK_ON_WR = 3;

  mdc_timing_set         base;
  longint                now_cycle;
  beat_t                 wplan              [longint];
  exp_read_t             reads              [            $];
  bit                    in_beat1;
  bit            [127:0] beat1_expect;
  bit                    beat1_check;
  bit                    beat1_fault;
  int                    beat1_missing_seen;
  bit            [255:0] tb_mem             [bit             [MDC_CADDR_W-1:0]];
  bit            [ 15:0] tb_row             [MDC_NUM_BANKS];
  int                    wr_fault;
  int                    last_k;
  int                    bursts_seen;
  int                    spurious_seen;
  int                    dropped_seen;
  int                    late_seen;
  int                    checks;
  int                    seed;

  // ==========================================================================
  // Cycle and command driving
  // ==========================================================================
  function automatic mdc_timing_set active();
    return u_phy.dev.tset[u_phy.dev.active_sp];
  endfunction

  function automatic void fail(string msg);
    u_phy.dev.print_counts();
    foreach (u_phy.fired[r]) $display("phy rule %s fired %0d times", r, u_phy.fired[r]);
    $fatal(1, "FAIL cycle %0d: %s", now_cycle, msg);
  endfunction

  // Read data of the cycle that just ended
  function automatic void sample_read();
    mdc_timing_set s = active();
    if (in_beat1) begin
      in_beat1 = 1'b0;
      if (!rd_valid && beat1_fault) begin
        beat1_missing_seen++;
        return;
      end
      if (!rd_valid) fail("beat 1 missing after beat 0");
      else if (beat1_check && rd_data != beat1_expect) fail("beat 1 data differs");
      return;
    end
    while (reads.size() > 0 && now_cycle > reads[0].cycle + s.rdly + s.rwin + 2 && !rd_valid) begin
      dropped_seen++;
      void'(reads.pop_front());
    end
    if (!rd_valid) return;
    if (reads.size() == 0) begin
      spurious_seen++;
      return;
    end
    begin
      exp_read_t r = reads.pop_front();
      last_k = int'(now_cycle - r.cycle - longint'(s.rdly));
      bursts_seen++;
      if (last_k > int'(s.rwin)) late_seen++;
      if (r.fault == 0 && (last_k < 0 || last_k > int'(s.rwin)))
        fail($sformatf("burst of cycle %0d at offset %0d outside the window", r.cycle, last_k));
      if (r.mrr) begin
        if (rd_data[7:0] != r.data[7:0]) fail($sformatf("MRR returned %02h, expected %02h", rd_data[7:0], r.data[7:0]));
      end else if (rd_data != r.data[127:0]) fail($sformatf("beat 0 of the read of cycle %0d differs", r.cycle));
      in_beat1     = 1'b1;
      beat1_expect = r.data[255:128];
      beat1_check  = !r.mrr;
      beat1_fault  = (r.fault != 0);
      checks++;
    end
  endfunction

  // One process drives the command port and write data, and checks read data.
  cmd_t   cmd_q   [$];
  longint cmd_at  [$];
  longint last_at;

  always @(posedge clk) begin
    if (rst_n) begin
      sample_read();
      now_cycle++;
      cmd_valid <= 1'b0;
      if (wplan.exists(now_cycle)) begin
        wr_valid <= wplan[now_cycle].valid;
        wr_data  <= wplan[now_cycle].data;
        wr_mask  <= wplan[now_cycle].mask;
        wplan.delete(now_cycle);
      end else begin
        wr_valid <= 1'b0;
        wr_data  <= '0;
        wr_mask  <= '0;
      end
      if (cmd_q.size() > 0 && cmd_at[0] <= now_cycle) begin
        void'(cmd_at.pop_front());
        drive(cmd_q.pop_front());
      end
    end
  end

  task automatic idle(int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic cmd_t cmd(bit [4:0] op, int bank = 0, int gap = 0, bit ap = 1'b0, int mra = 0, int mrop = 0);
    cmd_t c;
    c.op   = op;
    c.bank = 4'(bank);
    c.row  = 16'h0100 + 16'(bank);
    c.col  = 6'(bank + 3);
    c.ap   = ap;
    c.mra  = 8'(mra);
    c.mrop = 8'(mrop);
    c.gap  = gap;
    return c;
  endfunction

  function automatic bit [255:0] pattern();
    return {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
  endfunction

  // Drive one command in the current cycle and plan its data
  function automatic void drive(cmd_t c);
    mdc_timing_set s = active();
    bit [MDC_CADDR_W-1:0] k = mdc_dev_model::key(c.bank, tb_row[c.bank], c.col);
    cmd_valid <= 1'b1;
    cmd_op    <= c.op;
    cmd_bank  <= c.bank;
    cmd_row   <= c.row;
    cmd_col   <= c.col;
    cmd_ap    <= c.ap;
    cmd_mra   <= c.mra;
    cmd_mrop  <= c.mrop;
    if (c.op == MDC_OP_ACT) tb_row[c.bank] = c.row;

    if (c.op == MDC_OP_WR || c.op == MDC_OP_MWR) begin
      bit     [255:0] d = pattern();
      bit     [ 31:0] m = (c.op == MDC_OP_MWR) ? 32'h0000_FF0F : 32'h0;
      bit     [255:0] old = tb_mem.exists(k) ? tb_mem[k] : u_phy.dev.read_chunk(k);
      longint         at = now_cycle + longint'(s.wdly);
      if (wr_fault == WR_FAULT_MASK_ON_WR) m = 32'h0000_0001;
      if (wr_fault == WR_FAULT_LATE) at++;
      wplan[at] = '{1'b1, d[127:0], m[15:0]};
      if (wr_fault != WR_FAULT_DROP_BEAT1) wplan[at+1] = '{1'b1, d[255:128], m[31:16]};
      for (int i = 0; i < 32; i++) if (!m[i]) old[8*i+:8] = d[8*i+:8];
      tb_mem[k] = old;
    end

    if (c.op == MDC_OP_RD || c.op == MDC_OP_MRR) begin
      exp_read_t r;
      r.cycle = now_cycle;
      r.mrr   = (c.op == MDC_OP_MRR);
      r.data  = r.mrr ? 256'(expected_mr(c.mra)) : (tb_mem.exists(k) ? tb_mem[k] : u_phy.dev.read_chunk(k));
      r.fault = (u_phy.fault_next != u_phy.FAULT_NONE) ? 1 : 0;
      reads.push_back(r);
    end
  endfunction

  // Mode-register values the test expects back, by FSP-WR of the device
  bit [7:0] mr_expect[3][256];
  bit [7:0] mr16_expect;

  function automatic bit [7:0] expected_mr(bit [7:0] mra);
    if (mra == 16) return mr16_expect;
    if (mra == 4) return u_phy.dev.mr4_value;
    return mr_expect[mr16_expect[1:0]][mra];
  endfunction

  // Issue a sequence; the last command goes gap_delta cycles off its gap.
  function automatic void schedule(cmd_t seq[$], int gap_delta);
    longint at = (last_at > now_cycle) ? last_at : now_cycle;
    foreach (seq[i]) begin
      int gap = seq[i].gap + ((i == seq.size() - 1) ? gap_delta : 0);
      at += (gap < 1) ? 1 : gap;
      if (seq[i].op == MDC_OP_MRW && seq[i].mra == 16) mr16_expect = seq[i].mrop;
      else if (seq[i].op == MDC_OP_MRW) mr_expect[mr16_expect[1:0]][seq[i].mra] = seq[i].mrop;
      cmd_q.push_back(seq[i]);
      cmd_at.push_back(at);
    end
    last_at = at;
  endfunction

  // The delay lets the driver take this cycle first, so a sequence always
  // starts on the next cycle.
  task automatic run_seq(cmd_t seq[$], int gap_delta);
    #1;
    schedule(seq, gap_delta);
    while (cmd_q.size() > 0) @(posedge clk);
    @(posedge clk);
  endtask

  task automatic issue(cmd_t c);
    run_seq('{c}, 0);
  endtask

  // Back to a quiet, all-closed device with no constraint pending
  task automatic settle();
    idle(900);
    if (u_phy.dev.power_state == mdc_dev_model::PS_POWER_DOWN) issue(cmd(MDC_OP_PDX));
    if (u_phy.dev.power_state == mdc_dev_model::PS_SELF_REFRESH) issue(cmd(MDC_OP_SRX));
    idle(200);
    if (!u_phy.dev.all_closed()) issue(cmd(MDC_OP_PREA));
    idle(900);
    u_phy.dev.clear_counts();
    u_phy.clear_counts();
    reads.delete();
    in_beat1 = 1'b0;
    // Illegal cases can leave overlapping bursts behind, so expected data
    // restarts from the device contents.
    tb_mem.delete();
  endtask

  function automatic void use_set(mdc_timing_set s);
    u_phy.dev.set_tset(0, s);
    u_phy.dev.set_active(0);
  endfunction

  // ==========================================================================
  // Rule cases: the last command one cycle early must fire the rule, and on
  // its gap the whole sequence must be clean.
  // ==========================================================================
  class rule_case_t;
    string         rule;
    cmd_t          seq        [$];
    mdc_timing_set set;
    bit            bank16;
    bit            refpb_faw;
    bit            state_only;
  endclass

  rule_case_t cases       [$];
  bit         case_bank16;
  bit         case_faw;

  function automatic void add_rule(string rule, cmd_t seq[$], mdc_timing_set s = null, bit state_only = 1'b0);
    rule_case_t c = new();
    c.rule       = rule;
    c.seq        = seq;
    c.set        = (s == null) ? base : s;
    c.bank16     = case_bank16;
    c.refpb_faw  = case_faw;
    c.state_only = state_only;
    cases.push_back(c);
  endfunction

  function automatic void add_state(string rule, cmd_t seq[$]);
    add_rule(rule, seq, null, 1'b1);
  endfunction

  task automatic run_cases();
    foreach (cases[i]) begin
      u_phy.dev.bank16    = cases[i].bank16;
      u_phy.dev.refpb_faw = cases[i].refpb_faw;
      if (cases[i].state_only) state_case(cases[i].rule, cases[i].seq);
      else rule_case(cases[i].rule, cases[i].seq, cases[i].set);
    end
    u_phy.dev.bank16    = 1'b0;
    u_phy.dev.refpb_faw = 1'b0;
    cases.delete();
  endtask

  task automatic rule_case(string rule, cmd_t seq[$], mdc_timing_set s);
    int fired;
    use_set(s);
    settle();
    run_seq(seq, -1);
    idle(40);
    fired = u_phy.dev.count(rule) + u_phy.count(rule);
    if (fired == 0) fail($sformatf("rule %s did not fire one cycle early", rule));
    settle();
    run_seq(seq, 0);
    idle(40);
    if (u_phy.dev.violations != 0 || u_phy.errors != 0) begin
      u_phy.dev.print_counts();
      fail($sformatf(
           "legal sequence for %s reported %0d device and %0d PHY errors (%s)",
           rule,
           u_phy.dev.violations,
           u_phy.errors,
           u_phy.last_error
           ));
    end
    $display("rule %-16s fires one cycle early, quiet on its gap", rule);
    checks++;
    use_set(base);
  endtask

  // A single illegal stream that must fire a state rule
  task automatic state_case(string rule, cmd_t seq[$]);
    settle();
    run_seq(seq, 0);
    idle(40);
    if (u_phy.dev.count(rule) + u_phy.count(rule) == 0) fail($sformatf("state rule %s did not fire", rule));
    $display("rule %-28s fires", rule);
    checks++;
  endtask

  // ==========================================================================
  // Timing rules
  // ==========================================================================
  task automatic test_timing_rules();
    mdc_timing_set s = base;
    mdc_timing_set c;

    add_rule("tRCD", '{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_RD, 0, s.trcd)});
    add_rule("tRCD", '{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_WR, 0, s.trcd)});
    add_rule("tRCD", '{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_MWR, 0, s.trcd)});
    add_rule("tRAS", '{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_PRE, 0, s.tras)});
    add_rule("tRAS", '{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_PREA, 0, s.tras)});

    c = base.copy();
    c.trc = c.tras + c.trppb + 3;
    add_rule("tRC", '{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_PRE, 0, c.tras), cmd(MDC_OP_ACT, 0, c.trc - c.tras)}, c);
    add_rule("tRRD", '{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_ACT, 1, s.trrd)});
    add_rule("tFAW",
             '{
                 cmd(MDC_OP_ACT, 0),
                 cmd(MDC_OP_ACT, 1, s.trrd),
                 cmd(MDC_OP_ACT, 2, s.trrd),
                 cmd(MDC_OP_ACT, 3, s.trrd),
                 cmd(MDC_OP_ACT, 4, s.tfaw - 3 * s.trrd)
             });

    c = base.copy();
    c.trc = c.tras;
    add_rule("tRPpb", '{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_PRE, 0, c.tras), cmd(MDC_OP_ACT, 0, c.trppb)}, c);
    add_rule("tRPab", '{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_PREA, 0, c.tras), cmd(MDC_OP_ACT, 0, c.trpab)}, c);
    add_rule("tRPpb", '{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_PRE, 0, s.tras), cmd(MDC_OP_REFPB, 0, s.trppb)});
    add_rule("tRPpb", '{cmd(MDC_OP_ACT, 8), cmd(MDC_OP_PRE, 8, s.tras), cmd(MDC_OP_REFPB, 0, s.trppb)});
    add_rule("tRPpb", '{cmd(MDC_OP_ACT, 5), cmd(MDC_OP_PRE, 5, s.tras), cmd(MDC_OP_REFAB, 0, s.trppb)});
    add_rule("tRPpb", '{cmd(MDC_OP_ACT, 5), cmd(MDC_OP_PRE, 5, s.tras), cmd(MDC_OP_SRE, 0, s.trppb)});
    add_rule("tRPab", '{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_PREA, 0, s.tras), cmd(MDC_OP_REFAB, 0, s.trpab)});
    add_rule("tRPab", '{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_PREA, 0, s.tras), cmd(MDC_OP_REFPB, 3, s.trpab)});
    add_rule("tRPab", '{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_PREA, 0, s.tras), cmd(MDC_OP_SRE, 0, s.trpab)});
    add_rule("tPPD",
             '{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_ACT, 4, s.trrd), cmd(MDC_OP_PRE, 4, s.tras), cmd(MDC_OP_PRE, 0, s.tppd)});
    add_rule("tPPD", '{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_PRE, 0, s.tras), cmd(MDC_OP_PREA, 0, s.tppd)});

    add_rule("tCCD_L",
             '{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_ACT, 1, s.trrd), cmd(MDC_OP_RD, 0, s.trcd), cmd(MDC_OP_RD, 1, s.tccdl)});
    add_rule("tCCD_L",
             '{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_ACT, 1, s.trrd), cmd(MDC_OP_WR, 0, s.trcd), cmd(MDC_OP_WR, 1, s.tccdl)});
    add_rule("tCCD_S",
             '{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_ACT, 4, s.trrd), cmd(MDC_OP_WR, 0, s.trcd), cmd(MDC_OP_MWR, 4, s.tccds)});
    c = base.copy();
    c.rwin = 0;
    c.tccds = 3;
    add_rule("tCCD_S",
             '{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_ACT, 4, c.trrd), cmd(MDC_OP_RD, 0, c.trcd), cmd(MDC_OP_RD, 4, c.tccds)},
             c);
    add_rule("tCCDMW", '{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_WR, 0, s.trcd), cmd(MDC_OP_MWR, 0, s.tccdmw)});
    add_rule("tCCDMW", '{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_MWR, 0, s.trcd), cmd(MDC_OP_MWR, 0, s.tccdmw)});
    add_rule("tRTW", '{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_RD, 0, s.trcd), cmd(MDC_OP_WR, 0, s.trtw)});
    add_rule("tRTW",
             '{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_ACT, 4, s.trrd), cmd(MDC_OP_RD, 0, s.trcd), cmd(MDC_OP_MWR, 4, s.trtw)});
    add_rule("tWTR_L",
             '{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_ACT, 1, s.trrd), cmd(MDC_OP_WR, 0, s.trcd), cmd(MDC_OP_RD, 1, s.twtrl)});
    add_rule("tWTR_S",
             '{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_ACT, 4, s.trrd), cmd(MDC_OP_MWR, 0, s.trcd), cmd(MDC_OP_RD, 4, s.twtrs)});
    add_rule("tRTP", '{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_RD, 0, s.tras), cmd(MDC_OP_PRE, 0, s.trtp)});
    add_rule("tRTP", '{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_RD, 0, s.tras), cmd(MDC_OP_PREA, 0, s.trtp)});
    add_rule("tWTP", '{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_WR, 0, s.trcd), cmd(MDC_OP_PRE, 0, s.twtp)});
    add_rule("tWTP", '{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_MWR, 0, s.trcd), cmd(MDC_OP_PREA, 0, s.twtp)});

    c = base.copy();
    c.trc = c.trcd;
    add_rule("tRDA_ACT", '{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_RD, 0, c.trcd, 1), cmd(MDC_OP_ACT, 0, c.trdaact)}, c);
    add_rule("tWRA_ACT", '{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_WR, 0, c.trcd, 1), cmd(MDC_OP_ACT, 0, c.twraact)}, c);
    add_rule("tRDA_ACT", '{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_RD, 0, s.trcd, 1), cmd(MDC_OP_REFAB, 0, s.trdaact)});
    add_rule("tRDA_ACT", '{cmd(MDC_OP_ACT, 8), cmd(MDC_OP_RD, 8, s.trcd, 1), cmd(MDC_OP_REFPB, 0, s.trdaact)});
    add_rule("tRDA_ACT", '{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_RD, 0, s.trcd, 1), cmd(MDC_OP_PREA, 0, s.trdaact)});
    add_rule("tWRA_ACT", '{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_MWR, 0, s.trcd, 1), cmd(MDC_OP_SRE, 0, s.twraact)});
    add_rule("tWRA_ACT", '{cmd(MDC_OP_ACT, 2), cmd(MDC_OP_WR, 2, s.trcd, 1), cmd(MDC_OP_REFPB, 2, s.twraact)});

    // CA occupancy, one class at a time
    add_rule("CA occupancy", '{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_MRR, 0, s.ca_act, 0, 5)});
    c = base.copy();
    c.ca_col = 3;
    add_rule("CA occupancy", '{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_WR, 0, c.trcd), cmd(MDC_OP_MRR, 0, 3, 0, 5)}, c);
    c = base.copy();
    c.ca_pre = 3;
    add_rule("CA occupancy", '{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_PRE, 0, c.tras), cmd(MDC_OP_MRR, 0, 3, 0, 5)}, c);
    c = base.copy();
    c.ca_ref = 3;
    add_rule("CA occupancy", '{cmd(MDC_OP_REFPB, 0), cmd(MDC_OP_MRR, 0, 3, 0, 5)}, c);
    c = base.copy();
    c.ca_mr = 3;
    c.tmrw = 2;
    add_rule("CA occupancy", '{cmd(MDC_OP_MRW, 0, 0, 0, 1, 8'h11), cmd(MDC_OP_MRW, 0, 3, 0, 2, 8'h22)}, c);
    c = base.copy();
    c.ca_oth = 3;
    add_rule("CA occupancy", '{cmd(MDC_OP_ZQS), cmd(MDC_OP_MRR, 0, 3, 0, 5)}, c);

    // Mode registers, refresh, power states and calibration
    add_rule("tMRW", '{cmd(MDC_OP_MRW, 0, 0, 0, 1, 8'h11), cmd(MDC_OP_MRR, 0, s.tmrw, 0, 1)});
    add_rule("tMRD", '{cmd(MDC_OP_MRW, 0, 0, 0, 1, 8'h11), cmd(MDC_OP_ACT, 0, s.tmrd)});
    add_rule("tMRD", '{cmd(MDC_OP_MRR, 0, 0, 0, 5), cmd(MDC_OP_REFAB, 0, s.tmrd)});
    add_rule("tRFCab", '{cmd(MDC_OP_REFAB), cmd(MDC_OP_ACT, 0, s.trfcab)});
    add_rule("tRFCab", '{cmd(MDC_OP_REFAB), cmd(MDC_OP_MRR, 0, s.trfcab, 0, 5)});
    add_rule("tRFCpb", '{cmd(MDC_OP_REFPB, 0), cmd(MDC_OP_ACT, 0, s.trfcpb)});
    add_rule("tRFCpb", '{cmd(MDC_OP_REFPB, 0), cmd(MDC_OP_ACT, 8, s.trfcpb)});
    add_rule("tRFCpb", '{cmd(MDC_OP_REFPB, 1), cmd(MDC_OP_REFAB, 0, s.trfcpb)});
    add_rule("tpbR2pbR", '{cmd(MDC_OP_REFPB, 0), cmd(MDC_OP_REFPB, 1, s.tpbr2pbr)});
    add_rule("tpbR2act", '{cmd(MDC_OP_REFPB, 0), cmd(MDC_OP_ACT, 1, s.tpbr2act)});
    add_rule("tCKE", '{cmd(MDC_OP_PDE), cmd(MDC_OP_PDX, 0, s.tcke)});
    add_rule("tXP", '{cmd(MDC_OP_PDE), cmd(MDC_OP_PDX, 0, s.tcke), cmd(MDC_OP_ACT, 0, s.txp)});
    add_rule("tSR", '{cmd(MDC_OP_SRE), cmd(MDC_OP_SRX, 0, s.tsr)});
    add_rule("tXSR", '{cmd(MDC_OP_SRE), cmd(MDC_OP_SRX, 0, s.tsr), cmd(MDC_OP_ACT, 0, s.txsr)});
    add_rule("tZQCAL", '{cmd(MDC_OP_ZQS), cmd(MDC_OP_ZQL, 0, s.tzqcal)});
    add_rule("tZQLAT", '{cmd(MDC_OP_ZQS), cmd(MDC_OP_ZQL, 0, s.tzqcal), cmd(MDC_OP_ACT, 0, s.tzqlat)});
    c = base.copy();
    c.tmrw = 2;
    add_rule("read spacing", '{cmd(MDC_OP_MRR, 0, 0, 0, 5), cmd(MDC_OP_MRR, 0, c.rwin + 1, 0, 6)}, c);
    add_rule("read spacing", '{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_RD, 0, c.trcd), cmd(MDC_OP_MRR, 0, c.rwin + 1, 0, 5)}, c);
    run_cases();
  endtask

  // ==========================================================================
  // Bank organization and the REFPB options
  // ==========================================================================
  task automatic test_options();
    mdc_timing_set c = base.copy();
    int            earlier;

    // 16-bank organization has no bank groups.
    case_bank16 = 1'b1;
    add_rule("tCCD_S",
             '{
                 cmd(MDC_OP_ACT, 0),
                 cmd(MDC_OP_ACT, 1, base.trrd),
                 cmd(MDC_OP_WR, 0, base.trcd),
                 cmd(MDC_OP_WR, 1, base.tccds)
             });
    add_rule("tWTR_S",
             '{
                 cmd(MDC_OP_ACT, 0),
                 cmd(MDC_OP_ACT, 1, base.trrd),
                 cmd(MDC_OP_WR, 0, base.trcd),
                 cmd(MDC_OP_RD, 1, base.twtrs)
             });
    case_bank16 = 1'b0;

    // With REFPB_FAW a REFPB is an ACT for tRRD and tFAW.
    c.tpbr2act  = 2;
    c.tpbr2pbr  = 2;
    c.trrd      = 4;
    c.tfaw      = 18;
    case_faw    = 1'b1;
    add_rule("tRRD", '{cmd(MDC_OP_REFPB, 0), cmd(MDC_OP_ACT, 1, c.trrd)}, c);
    add_rule("tRRD", '{cmd(MDC_OP_ACT, 1), cmd(MDC_OP_REFPB, 0, c.trrd)}, c);
    add_rule("tRRD", '{cmd(MDC_OP_REFPB, 0), cmd(MDC_OP_REFPB, 1, c.trrd)}, c);
    add_rule("tFAW",
             '{
                 cmd(MDC_OP_REFPB, 0),
                 cmd(MDC_OP_ACT, 1, c.trrd),
                 cmd(MDC_OP_ACT, 2, c.trrd),
                 cmd(MDC_OP_ACT, 3, c.trrd),
                 cmd(MDC_OP_ACT, 4, c.tfaw - 3 * c.trrd)
             },
             c);

    case_faw = 1'b0;
    run_cases();

    // The same stream is legal without the option.
    use_set(c);
    settle();
    earlier = u_phy.dev.violations;
    run_seq(
        '{
            cmd(MDC_OP_REFPB, 0),
            cmd(MDC_OP_ACT, 1, c.trrd),
            cmd(MDC_OP_ACT, 2, c.trrd),
            cmd(MDC_OP_ACT, 3, c.trrd),
            cmd(MDC_OP_ACT, 4, c.tfaw - 3 * c.trrd - 1)
        },
        0);
    idle(20);
    if (u_phy.dev.violations != earlier) fail("REFPB counted in tFAW without REFPB_FAW");
    $display("REFPB outside the four-activate window without REFPB_FAW");
    use_set(base);
  endtask

  // ==========================================================================
  // Bank-state and power-state rules
  // ==========================================================================
  task automatic test_state_rules();
    add_state("ACT to open bank", '{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_ACT, 0, base.trc)});
    add_state("column to closed bank", '{cmd(MDC_OP_RD, 3)});
    add_state("column to closed bank",
              '{cmd(MDC_OP_ACT, 3), cmd(MDC_OP_WR, 3, base.trcd, 1), cmd(MDC_OP_WR, 3, base.twraact)});
    add_state("PRE to closed bank", '{cmd(MDC_OP_PRE, 3)});
    add_state("REFAB with banks open", '{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_REFAB, 0, base.tras)});
    add_state("REFPB with bank open", '{cmd(MDC_OP_ACT, 8), cmd(MDC_OP_REFPB, 0, 50)});
    add_state("REFPB bank above 7", '{cmd(MDC_OP_REFPB, 9)});
    add_state("PDE with banks open", '{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_PDE, 0, 50)});
    add_state("SRE with banks open", '{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_SRE, 0, 50)});
    add_state("MRW with banks open", '{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_MRW, 0, 50, 0, 2, 8'h05)});
    add_state("command in power-down", '{cmd(MDC_OP_PDE), cmd(MDC_OP_MRR, 0, 50, 0, 5)});
    add_state("command in self-refresh", '{cmd(MDC_OP_SRE), cmd(MDC_OP_ACT, 0, 50)});
    add_state("PDX outside power-down", '{cmd(MDC_OP_PDX)});
    add_state("SRX outside self-refresh", '{cmd(MDC_OP_SRX)});
    add_state("opcode", '{cmd(MDC_OP_NOP)});
    add_state("opcode", '{cmd(5'd20)});
    run_cases();
  endtask

  // ==========================================================================
  // Data paths of the PHY model
  // ==========================================================================
  task automatic test_data();
    mdc_timing_set c;

    // Writes, masked writes and reads to several banks, reads checked
    settle();
    u_phy.rd_k_random = 1'b1;
    for (int b = 0; b < 4; b++) run_seq('{cmd(MDC_OP_ACT, 4 * b, 10)}, 0);
    for (int i = 0; i < 40; i++) begin
      int b = 4 * ($urandom % 4);
      bit [4:0] op = ($urandom % 3 == 0) ? MDC_OP_RD : (($urandom % 2) ? MDC_OP_WR : MDC_OP_MWR);
      cmd_t x = cmd(op, b, 30);
      x.col = 6'($urandom % 3);
      run_seq('{x}, 0);
    end
    idle(40);
    if (u_phy.dev.violations != 0 || u_phy.errors != 0) fail("data stream reported errors");
    if (bursts_seen == 0 || u_phy.writes_taken == 0) fail("no read or write data moved");
    $display("data stream: %0d bursts checked, %0d writes taken", bursts_seen, u_phy.writes_taken);

    // A read keeps the data of its own turn when a later write lands first.
    c = base.copy();
    c.rdly = 30;
    c.rwin = 0;
    use_set(c);
    settle();
    run_seq('{cmd(MDC_OP_ACT, 6), cmd(MDC_OP_WR, 6, c.trcd), cmd(MDC_OP_RD, 6, c.twtrl), cmd(MDC_OP_WR, 6, c.trtw)}, 0);
    idle(60);
    if (u_phy.dev.violations != 0 || u_phy.errors != 0) fail("read with a later write reported errors");
    $display("read before a later write returns the older data");
    use_set(base);

    // Write data errors
    settle();
    wr_fault = WR_FAULT_DROP_BEAT1;
    run_seq('{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_WR, 0, base.trcd)}, 0);
    wr_fault = WR_FAULT_NONE;
    idle(20);
    if (u_phy.count("write data missing") == 0) fail("missing beat 1 not detected");
    settle();
    wr_fault = WR_FAULT_LATE;
    run_seq('{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_WR, 0, base.trcd)}, 0);
    wr_fault = WR_FAULT_NONE;
    idle(20);
    if (u_phy.count("write data missing") == 0 || u_phy.count("write data not expected") == 0)
      fail("late write data not detected");
    settle();
    wr_fault = WR_FAULT_MASK_ON_WR;
    run_seq('{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_WR, 0, base.trcd)}, 0);
    wr_fault = WR_FAULT_NONE;
    idle(20);
    if (u_phy.count("mask on WR") == 0) fail("mask on WR not detected");
    settle();
    wplan[now_cycle+3] = '{1'b1, 128'h1, 16'h0};
    idle(10);
    if (u_phy.count("write data not expected") == 0) fail("stray write data not detected");
    $display("write data checks fire on missing, late, stray and masked WR data");

    // Read windows at fixed offsets
    for (int k = 0; k <= int'(base.rwin); k++) begin
      settle();
      u_phy.rd_k_random = 1'b0;
      u_phy.rd_k_fixed  = k;
      run_seq('{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_RD, 0, base.trcd)}, 0);
      idle(30);
      if (last_k != k) fail($sformatf("burst at offset %0d, %0d requested", last_k, k));
    end
    u_phy.rd_k_random = 1'b1;
    $display("read bursts start at every offset of the window");

    // Fault injection
    settle();
    dropped_seen = 0;
    u_phy.inject_fault(u_phy.FAULT_DROP);
    run_seq('{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_RD, 0, base.trcd)}, 0);
    idle(30);
    if (dropped_seen != 1) fail("dropped burst still arrived");
    for (int late = 1; late <= 2; late++) begin
      settle();
      u_phy.inject_fault((late == 1) ? u_phy.FAULT_LATE1 : u_phy.FAULT_LATE2);
      run_seq('{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_RD, 0, base.trcd)}, 0);
      idle(30);
      if (last_k != int'(base.rwin) + late) fail($sformatf("late burst at offset %0d", last_k));
    end
    settle();
    u_phy.inject_fault(u_phy.FAULT_NO_BEAT1);
    run_seq('{cmd(MDC_OP_ACT, 0), cmd(MDC_OP_RD, 0, base.trcd)}, 0);
    idle(30);
    if (beat1_missing_seen != 1) fail("burst without beat 1 not seen");
    settle();
    spurious_seen = 0;
    u_phy.inject_spurious();
    idle(10);
    if (spurious_seen != 2) fail($sformatf("spurious burst gave %0d beats", spurious_seen));
    $display("fault injection: dropped, late by one and two, no beat 1, and spurious bursts seen");
  endtask

  // ==========================================================================
  // Mode registers and FSPs
  // ==========================================================================
  task automatic test_mode_registers();
    mdc_timing_set t1 = mdc_timing_set::lpddr5_like(2500, 1);
    mdc_timing_set t2 = mdc_timing_set::lpddr5_like(5000, 2);
    cmd_t          seq                                       [$];
    int            bad;

    settle();
    // Write set 1's table into FSP 1 while FSP 0 operates, then switch FSP-OP.
    seq.push_back(cmd(MDC_OP_MRW, 0, 0, 0, 16, 8'h01));
    for (int i = 0; i < int'(t1.mr_count); i++)
      seq.push_back(cmd(MDC_OP_MRW, 0, base.tmrw, 0, t1.mr_addr[i], t1.mr_op[i]));
    seq.push_back(cmd(MDC_OP_MRR, 0, base.tmrw, 0, t1.mr_addr[0]));
    seq.push_back(cmd(MDC_OP_MRW, 0, base.tmrw, 0, 16, 8'h05));
    run_seq(seq, 0);
    idle(40);
    if (u_phy.dev.fsp_op() != 1 || u_phy.dev.fsp_wr() != 1) fail("MR16 did not select FSP 1");
    bad = u_phy.dev.check_mr_table(t1, "set 1");
    if (bad != 0) fail("FSP 1 does not hold set 1");
    bad = u_phy.dev.check_mr_table(t2, "set 2");
    if (bad == 0 || u_phy.dev.count("mode registers") == 0) fail("mode-register check passed a wrong table");
    $display("mode registers: FSP 1 holds set 1, a wrong table is detected, MRR returns the operand");

    // MR4 returns the temperature code
    settle();
    u_phy.dev.mr4_value = 8'h05;
    run_seq('{cmd(MDC_OP_MRR, 0, 0, 0, 4)}, 0);
    idle(30);
    if (u_phy.dev.mr4_seen != 8'h05) fail("MR4 read not recorded");
    u_phy.dev.mr4_value = 8'h03;
    run_seq('{cmd(MDC_OP_MRR, 0, 20, 0, 4)}, 0);
    idle(30);
    run_seq('{cmd(MDC_OP_MRW, 0, 20, 0, 16, 8'h00)}, 0);
    mr16_expect = 8'h00;
    idle(30);
  endtask

  // ==========================================================================
  // Refresh deadlines
  // ==========================================================================
  task automatic test_refresh();
    mdc_timing_set c = base.copy();
    longint        limit;

    c.tick   = 10;
    c.refiab = 8;
    c.refipb = 8;
    c.trfcab = 40;
    use_set(c);
    settle();

    // All-bank, POSTPONE 1: one REFAB due every 80 cycles, 2 x 80 + 10 per bank
    u_phy.dev.start_refresh_check(u_phy.last_edge, 1'b0, 1);
    limit = u_phy.dev.bank_limit_ps() / u_phy.period;
    if (limit != 170) fail($sformatf("all-bank refresh limit %0d cycles, expected 170", limit));
    for (int i = 0; i < 6; i++) run_seq('{cmd(MDC_OP_REFAB, 0, 75)}, 0);
    if (u_phy.dev.count("refresh deadline") + u_phy.dev.count("refresh debt") != 0) fail("refresh check fired on time");
    idle(260);
    if (u_phy.dev.count("refresh deadline") != 16) fail("refresh deadline did not fire for every bank");
    if (u_phy.dev.count("refresh debt") == 0) fail("refresh debt did not fire");

    // Per-bank, POSTPONE 2: pair 7 left out of the rounds
    settle();
    u_phy.dev.start_refresh_check(u_phy.last_edge, 1'b1, 2);
    for (int i = 0; i < 24; i++) run_seq('{cmd(MDC_OP_REFPB, i % 8, 60)}, 0);
    if (u_phy.dev.violations != 0) fail("per-bank check fired on time");
    for (int i = 0; i < 35; i++) run_seq('{cmd(MDC_OP_REFPB, i % 7, 60)}, 0);
    if (u_phy.dev.count("refresh deadline") != 2 || u_phy.dev.violations != 2)
      fail($sformatf(
           "per-bank deadline fired %0d times, expected for banks 7 and 15 only", u_phy.dev.count("refresh deadline")));

    // MR4 is ignored with polling off, and a hotter code shortens the interval.
    settle();
    u_phy.dev.mr4_en = 1'b0;
    u_phy.dev.start_refresh_check(u_phy.last_edge, 1'b0, 1);
    u_phy.dev.mr4_value = 8'h05;
    run_seq('{cmd(MDC_OP_MRR, 0, 0, 0, 4)}, 0);
    for (int i = 0; i < 5; i++) run_seq('{cmd(MDC_OP_REFAB, 0, 75)}, 0);
    if (u_phy.dev.violations != 0) fail("MR4 code applied with polling off");
    settle();
    u_phy.dev.mr4_en = 1'b1;
    u_phy.dev.start_refresh_check(u_phy.last_edge, 1'b0, 1);
    run_seq('{cmd(MDC_OP_MRR, 0, 0, 0, 4)}, 0);
    idle(100);
    if (u_phy.dev.count("refresh debt") == 0) fail("debt at the hot rate did not fire");
    u_phy.dev.mr4_value = 8'h03;
    run_seq('{cmd(MDC_OP_MRR, 0, 20, 0, 4)}, 0);
    u_phy.dev.mr4_en = 1'b0;

    // Self-refresh covers its own time, and the check can be turned off.
    settle();
    u_phy.dev.start_refresh_check(u_phy.last_edge, 1'b0, 0);
    run_seq('{cmd(MDC_OP_SRE, 0, 2), cmd(MDC_OP_SRX, 0, 400)}, 0);
    idle(60);
    if (u_phy.dev.violations != 0) fail("refresh check fired across self-refresh");
    u_phy.dev.stop_refresh_check("self-test of the switch");
    idle(400);
    if (u_phy.dev.violations != 0) fail("refresh check fired while off");
    $display("refresh checks: all-bank, per-bank pairs, debt, MR4 rate and self-refresh");
    use_set(base);
  endtask

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  typedef enum int {
    SIG_FREQ_ACK,
    SIG_CLKM_ACK,
    SIG_UPD_REQ,
    SIG_TRAIN_REQ,
    SIG_TRAIN_DONE
  } watch_e;

  function automatic logic watched(watch_e which);
    case (which)
      SIG_FREQ_ACK:  return freq_ack;
      SIG_CLKM_ACK:  return clkm_ack;
      SIG_UPD_REQ:   return upd_req;
      SIG_TRAIN_REQ: return train_req;
      default:       return train_done;
    endcase
  endfunction

  task automatic wait_for(watch_e which, logic value, int limit, string what);
    int n = 0;
    while (watched(
        which
    ) !== value) begin
      @(posedge clk);
      if (++n > limit) fail($sformatf("timeout waiting for %s", what));
    end
  endtask

  // The switch as the controller runs it: both handshakes, then the clock
  task automatic switch_to(int sp);
    freq_fsp <= 2'(sp);
    freq_req <= 1'b1;
    @(posedge clk);
    wait_for(SIG_FREQ_ACK, 1'b1, 100, "phy_freq_ack");
    freq_req <= 1'b0;
    @(posedge clk);
    wait_for(SIG_FREQ_ACK, 1'b0, 100, "phy_freq_ack low");
    clkm_fsp <= 2'(sp);
    clkm_req <= 1'b1;
    @(posedge clk);
    wait_for(SIG_CLKM_ACK, 1'b1, 100, "clkm_ack");
    clkm_req <= 1'b0;
    @(posedge clk);
    wait_for(SIG_CLKM_ACK, 1'b0, 100, "clkm_ack low");
    @(posedge clk);
  endtask

  // MR16 to write the other FSP, the table, then MR16 to operate from it
  function automatic cmd_t_q mr_sequence(int fsp, mdc_timing_set t);
    cmd_t_q seq;
    int     other = 1 - fsp;
    seq.push_back(cmd(MDC_OP_MRW, 0, 0, 0, 16, (other << 2) | fsp));
    for (int i = 0; i < int'(t.mr_count); i++)
    seq.push_back(cmd(MDC_OP_MRW, 0, 8, 0, int'(t.mr_addr[i]), int'(t.mr_op[i])));
    seq.push_back(cmd(MDC_OP_MRW, 0, 8, 0, 16, (fsp << 2) | fsp));
    return seq;
  endfunction

  task automatic test_handshakes();
    mdc_timing_set slow = mdc_timing_set::lpddr5_like(10000, 3);
    longint        t_zqs;
    longint        need;
    longint        fast;
    longint        t0;

    u_phy.dev.set_tset(3, slow);
    u_clkm.period_ps[3] = 10000;

    // Update handshake: request, ack, release, and the checks inside it
    settle();
    u_phy.request_update(12);
    wait_for(SIG_UPD_REQ, 1'b1, 20, "phy_upd_req");
    upd_ack <= 1'b1;
    @(posedge clk);
    issue(cmd(MDC_OP_MRR, 0, 0, 0, 5));
    wait_for(SIG_UPD_REQ, 1'b0, 40, "phy_upd_req low");
    upd_ack <= 1'b0;
    idle(30);
    if (u_phy.count("command in PHY update") != 1) fail("command in PHY update not detected");
    if (u_phy.updates != 1) fail("update not counted");

    settle();
    u_phy.request_update(5);
    wait_for(SIG_UPD_REQ, 1'b1, 20, "phy_upd_req");
    run_seq('{cmd(MDC_OP_MRR, 0, 0, 0, 5)}, 0);
    upd_ack <= 1'b1;
    @(posedge clk);
    wait_for(SIG_UPD_REQ, 1'b0, 40, "phy_upd_req low");
    upd_ack <= 1'b0;
    idle(30);
    if (u_phy.count("data in flight at PHY update") == 0) fail("update ack with data in flight not detected");

    // Retraining from the PHY and from the controller
    settle();
    u_phy.request_training(15);
    wait_for(SIG_TRAIN_REQ, 1'b1, 20, "phy_train_req");
    train_start <= 1'b1;
    @(posedge clk);
    wait_for(SIG_TRAIN_REQ, 1'b0, 5, "phy_train_req low");
    issue(cmd(MDC_OP_MRR, 0, 0, 0, 5));
    wait_for(SIG_TRAIN_DONE, 1'b1, 40, "phy_train_done");
    train_start <= 1'b0;
    @(posedge clk);
    wait_for(SIG_TRAIN_DONE, 1'b0, 5, "phy_train_done low");
    idle(30);
    if (u_phy.count("command in retraining") != 1 || u_phy.errors != 1) fail("retraining handshake checks");
    settle();
    run_seq('{cmd(MDC_OP_ACT, 2)}, 0);
    idle(100);
    train_start <= 1'b1;
    @(posedge clk);
    wait_for(SIG_TRAIN_DONE, 1'b1, 40, "phy_train_done");
    train_start <= 1'b0;
    @(posedge clk);
    if (u_phy.count("banks open at retraining") != 1) fail("retraining with a bank open not detected");
    settle();
    run_seq('{cmd(MDC_OP_REFAB)}, 0);
    train_start <= 1'b1;
    @(posedge clk);
    wait_for(SIG_TRAIN_DONE, 1'b1, 40, "phy_train_done");
    train_start <= 1'b0;
    @(posedge clk);
    if (u_phy.count("constraints pending at retraining") != 1) fail("retraining inside tRFCab not detected");
    settle();
    train_start <= 1'b1;
    @(posedge clk);
    wait_for(SIG_TRAIN_DONE, 1'b1, 40, "phy_train_done");
    train_start <= 1'b0;
    @(posedge clk);
    idle(5);
    train_start <= 1'b1;
    @(posedge clk);
    train_start <= 1'b0;
    idle(5);
    if (u_phy.count("retraining") == 0) fail("start dropped before done not detected");
    idle(60);
    $display("update and retraining handshakes answered and checked");

    // Frequency change: a command inside it, and a rule carried across it
    settle();
    freq_fsp <= 2'd0;
    freq_req <= 1'b1;
    @(posedge clk);
    issue(cmd(MDC_OP_MRR, 0, 0, 0, 5));
    wait_for(SIG_FREQ_ACK, 1'b1, 100, "phy_freq_ack");
    freq_req <= 1'b0;
    @(posedge clk);
    wait_for(SIG_FREQ_ACK, 1'b0, 100, "phy_freq_ack low");
    idle(30);
    if (u_phy.count("command in frequency change") != 1) fail("command in frequency change not detected");
    settle();
    clkm_fsp <= 2'd0;
    clkm_req <= 1'b1;
    @(posedge clk);
    issue(cmd(MDC_OP_MRR, 0, 0, 0, 5));
    wait_for(SIG_CLKM_ACK, 1'b1, 100, "clkm_ack");
    clkm_req <= 1'b0;
    @(posedge clk);
    wait_for(SIG_CLKM_ACK, 1'b0, 100, "clkm_ack low");
    idle(30);
    if (u_phy.count("command in clock change") != 1) fail("command in clock change not detected");

    for (int pass = 0; pass < 2; pass++) begin
      bit early = (pass == 0);
      settle();
      switch_to(3);
      if (u_phy.period != 10000) fail($sformatf("period %0d ps after the switch to set point 3", u_phy.period));
      idle(int'(slow.tfc) + 2);
      run_seq('{cmd(MDC_OP_ZQS)}, 0);
      t_zqs = u_phy.dev.last_cmd.t;
      need  = t_zqs + longint'(slow.tzqcal) * 10000;
      switch_to(0);
      fast = longint'(u_clkm.period_ps[0]);
      if (u_phy.period != fast) fail("period not restored after the switch to set point 0");
      // A command driven now is sampled one clock later.
      while ($time + (early ? 3 * fast : 2 * fast) < need) @(posedge clk);
      issue(cmd(MDC_OP_ZQL));
      idle(40);
      if (early && u_phy.dev.count("tZQCAL") != 1) fail("tZQCAL carried across the switch did not fire");
      if (!early && u_phy.dev.violations != 0) fail("legal ZQL after the switch reported a violation");
      // The stream breaks the rule that a switch waits for every constraint.
      if (u_phy.count("constraints pending at frequency change") != 1) fail("switch inside tZQCAL not detected");
    end
    $display("tZQCAL of the slow set holds %0d ps across a switch to the fast set", slow.tzqcal * 10000);

    // Checks at the switch: tFC, pending constraints, open banks, and the
    // device FSP that must hold the target table
    settle();
    switch_to(0);
    issue(cmd(MDC_OP_MRR, 0, 0, 0, 5));
    idle(20);
    if (u_phy.dev.count("tFC") != 1) fail("command inside tFC not detected");
    settle();
    run_seq('{cmd(MDC_OP_REFAB)}, 0);
    switch_to(0);
    if (u_phy.count("constraints pending at frequency change") != 1) fail("switch inside tRFCab not detected");
    settle();
    run_seq('{cmd(MDC_OP_ACT, 9)}, 0);
    idle(100);
    switch_to(0);
    if (u_phy.count("banks open at frequency change") != 1) fail("switch with a bank open not detected");
    settle();
    u_phy.check_mr_at_switch = 1'b1;
    u_phy.fsp_at_last_switch = 0;
    switch_to(3);
    if (u_phy.count("FSP alternation") != 1 || u_phy.count("mode registers at frequency change") != 1)
      fail("switch without the mode-register writes not detected");
    idle(int'(slow.tfc) + 2);
    switch_to(0);
    settle();
    u_phy.fsp_at_last_switch = 0;
    run_seq(mr_sequence(1, slow), 0);
    idle(60);
    switch_to(3);
    idle(int'(slow.tfc) + 2);
    run_seq(mr_sequence(0, base), 0);
    idle(60);
    switch_to(0);
    idle(200);
    if (u_phy.errors != 0 || u_phy.dev.violations != 0)
      fail("switch sequence with the right mode registers reported errors");
    u_phy.check_mr_at_switch = 1'b0;
    $display("switch checks: tFC, pending constraints, open banks, FSP alternation and mode-register tables");

    // The clock period changes mid-run without a handshake.
    settle();
    t0 = u_phy.period;
    u_clkm.set_period(2000);
    idle(4);
    if (u_phy.period != 2000) fail("set_period did not change the clock");
    u_clkm.set_period(int'(t0));
    idle(4);
  endtask

  // ==========================================================================
  // First legal cycle and the miss list
  // ==========================================================================
  task automatic test_first_legal();
    mdc_timing_set s = base;
    int rd0 = int'(s.trcd);
    int rd4 = (int'(s.trrd + s.trcd) > rd0 + int'(mdc_dev_model::max2(
        s.tccds, s.rwin + 1
    ))) ? int'(s.trrd + s.trcd) : rd0 + int'(mdc_dev_model::max2(
        s.tccds, s.rwin + 1
    ));
    int pre0 = (int'(s.tras) > rd0 + int'(s.trtp)) ? int'(s.tras) : rd0 + int'(s.trtp);
    int pre4 = int'(mdc_dev_model::max2(mdc_dev_model::max2(s.trrd + s.tras, rd4 + s.trtp), pre0 + s.tppd));
    cmd_t seq[$];

    // Every command on its first legal cycle
    settle();
    seq = '{
        cmd(MDC_OP_ACT, 0),
        cmd(MDC_OP_ACT, 4, s.trrd),
        cmd(MDC_OP_RD, 0, rd0 - s.trrd),
        cmd(MDC_OP_RD, 4, rd4 - rd0),
        cmd(MDC_OP_PRE, 0, pre0 - rd4),
        cmd(MDC_OP_PRE, 4, pre4 - pre0)
    };
    run_seq(seq, 0);
    idle(40);
    // The first ACT follows an idle stretch, so it is listed by definition.
    if (u_phy.dev.violations != 0) fail("first-legal stream reported a violation");
    if (u_phy.dev.misses.size() != 1 || u_phy.dev.misses[0].op != MDC_OP_ACT) begin
      u_phy.dev.print_misses();
      fail("first-legal stream listed misses after its first command");
    end

    // The second RD three cycles late
    settle();
    seq = '{
        cmd(MDC_OP_ACT, 0),
        cmd(MDC_OP_ACT, 4, s.trrd),
        cmd(MDC_OP_RD, 0, rd0 - s.trrd),
        cmd(MDC_OP_RD, 4, rd4 - rd0 + 3)
    };
    run_seq(seq, 0);
    idle(40);
    u_phy.dev.print_misses();
    if (u_phy.dev.misses.size() != 2) fail("late RD not listed as a miss");
    if (u_phy.dev.misses[1].cyc - u_phy.dev.misses[1].first_cyc != 3) fail("miss distance is not 3 cycles");
    if (u_phy.dev.misses[1].rule != "read spacing" && u_phy.dev.misses[1].rule != "tRCD")
      fail($sformatf("miss bound by %s", u_phy.dev.misses[1].rule));
    $display(
        "first legal cycle: an on-time stream lists only its first command, a late RD is listed with its binding rule");
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    u_phy.dev.verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    base      = mdc_timing_set::lpddr5_like(1667, 0);
    base.tfaw = 16;
    u_phy.dev.set_tset(0, base);
    u_phy.dev.set_active(0);
    u_phy.dev.fatal_on_violation = 1'b0;
    u_phy.fatal_on_error         = 1'b0;
    u_clkm.fatal_on_error        = 1'b0;
    u_clkm.set_point(0);
    u_phy.dev.preload_mr(0, base);
    for (int i = 0; i < int'(base.mr_count); i++) mr_expect[0][base.mr_addr[i]] = base.mr_op[i];
    mr16_expect = 8'h00;

    rst_n       = 1'b0;
    cmd_valid   = 1'b0;
    cmd_op      = '0;
    cmd_bank    = '0;
    cmd_row     = '0;
    cmd_col     = '0;
    cmd_ap      = 1'b0;
    cmd_mra     = '0;
    cmd_mrop    = '0;
    wr_valid    = 1'b0;
    wr_data     = '0;
    wr_mask     = '0;
    freq_req    = 1'b0;
    freq_fsp    = '0;
    upd_ack     = 1'b0;
    train_start = 1'b0;
    clkm_req    = 1'b0;
    clkm_fsp    = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    idle(4);

    test_timing_rules();
    test_options();
    test_state_rules();
    test_data();
    test_mode_registers();
    test_refresh();
    test_handshakes();
    test_first_legal();

    $display("PASS tb_models: %0d checks, seed %0d", checks, seed);
    $finish;
  end

  // ==========================================================================
  // Watchdog
  // ==========================================================================
  initial begin
    #(64'd2_000_000_000);
    $fatal(1, "FAIL watchdog expired at cycle %0d", now_cycle);
  end

endmodule
