// ============================================================================
// mdc_join_mon.sv : aligned all-bank refresh monitor at the ports
// ============================================================================

module mdc_join_mon
  import mdc_dv_pkg::*;
  import mdc_ref_pkg::*;
#(
    parameter int NUM_CH       = 2,
    parameter bit MAINT_EXCEPT = 1'b0
) (
    input logic                clk,
    input logic                rst_n,
    input logic                apb_psel,
    input logic                apb_penable,
    input logic                apb_pwrite,
    input logic [        11:0] apb_paddr,
    input logic [        31:0] apb_pwdata,
    input logic [         3:0] apb_pstrb,
    input logic                apb_pready,
    input logic                apb_pslverr,
    input logic [  NUM_CH-1:0] phy_cmd_valid,
    input logic [NUM_CH*5-1:0] phy_cmd_op,
    input logic [  NUM_CH-1:0] phy_rd_valid,
    input logic [  NUM_CH-1:0] phy_wr_valid,
    input logic [  NUM_CH-1:0] phy_freq_req,
    input logic [  NUM_CH-1:0] phy_freq_ack,
    input logic [  NUM_CH-1:0] phy_upd_req,
    input logic [  NUM_CH-1:0] phy_upd_ack,
    input logic [  NUM_CH-1:0] phy_train_req,
    input logic [  NUM_CH-1:0] phy_train_start,
    input logic [  NUM_CH-1:0] phy_train_done,
    input logic [  NUM_CH-1:0] phy_init_req,
    input logic [  NUM_CH-1:0] phy_init_ack,
    input logic                clkm_req,
    input logic                clkm_ack,
    input logic [       4*32-1:0] axi_araddr,
    input logic [        4*8-1:0] axi_arlen,
    input logic [        4*3-1:0] axi_arsize,
    input logic [        4*2-1:0] axi_arburst,
    input logic [         3:0] axi_arvalid,
    input logic [         3:0] axi_arready,
    input logic [         3:0] axi_rvalid,
    input logic [         3:0] axi_rready,
    input logic [         3:0] axi_rlast,
    input logic [       4*32-1:0] axi_awaddr,
    input logic [        4*8-1:0] axi_awlen,
    input logic [        4*3-1:0] axi_awsize,
    input logic [        4*2-1:0] axi_awburst,
    input logic [         3:0] axi_awvalid,
    input logic [         3:0] axi_awready,
    input logic [         3:0] axi_wvalid,
    input logic [         3:0] axi_bvalid,
    input logic [         3:0] axi_bready
);

  // ==========================================================================
  // Settings
  // ==========================================================================
  // A lone REFAB is judged DECIDE cycles after it, once any window that the
  // other channel was preparing in its cycle has opened. Debts come from the
  // device model's due count, which trails the block by up to one tick, taken
  // MARGIN cycles early so that they never exceed the block's own.
  // SETTLE covers the registers between the ports and the refresh engine,
  // and DATA_SETTLE also the end of a read window after its last beat.
  // WAIT_SLACK stretches the wait after a lone REFAB or SRX over the
  // registered join terms.
  localparam int DEPTH = 4096;
  localparam int DECIDE = 1024;
  localparam int MARGIN = 8;
  localparam int SETTLE = 16;
  localparam int DATA_SETTLE = 32;
  localparam int WAIT_SLACK = 4;
  localparam int SWITCH_LIMIT = 20000;

  // ==========================================================================
  // Per-cycle record
  // ==========================================================================
  typedef struct packed {
    logic       valid;
    logic [4:0] op;
    logic       check_on;
    logic       self_refresh;
    logic       window;
    logic       opens;
    logic       idle;
  } chan_rec_t;

  typedef struct {
    chan_rec_t ch;
    longint    due;
    longint    issued;
    longint    wait_until;
  } rec_t;

  rec_t         rec            [NUM_CH] [DEPTH];
  bit           ref_en_rec     [ DEPTH];
  int           postpone_rec   [ DEPTH];
  int           pullin_rec     [ DEPTH];

  mdc_dev_model dev            [NUM_CH];
  longint       cycle;
  longint       candidates     [     $];

  // Register copies
  bit           ref_en;
  bit           ref_pb;
  int           postpone;
  int           pullin;
  int           idle_limit;
  bit           switch_busy;
  bit           switch_swap;
  longint       switch_at;
  bit    [31:0] amap           [     4];
  mdc_addr_map  map            = new();

  // Accepted work per channel
  int           reads_out      [     4];
  longint       read_chunks    [NUM_CH];
  longint       write_chunks   [NUM_CH];
  longint       last_busy      [NUM_CH];
  int           unmatched;
  longint       wait_until     [NUM_CH];
  longint       last_traffic   [NUM_CH];
  longint       last_command   [NUM_CH];
  bit           train_start_q  [NUM_CH];
  bit           upd_ack_q      [NUM_CH];
  bit           freq_req_q     [NUM_CH];
  bit           init_req_q     [NUM_CH];

  // Results
  int           pairs;
  int           lone_checked;
  int           lone_allowed;
  int           lone_waiting;
  int           lone_excepted;
  int           lone_unchecked;
  int           violations;
  int           near_splits;
  longint       last_lone      [NUM_CH];
  bit           seen_on;

  function automatic void set_models(mdc_dev_model d0, mdc_dev_model d1);
    dev[0]       = d0;
    dev[1]       = d1;
    last_lone[0] = -1;
    last_lone[1] = -1;
  endfunction

  // ==========================================================================
  // Register snoop
  // ==========================================================================
  // A switch counts from its request write until 64 cycles after its
  // clock-manager handshake. A request that raises no handshake within
  // SWITCH_LIMIT cycles was refused.
  always @(posedge clk) begin
    if (!rst_n) begin
      ref_en      <= 1'b0;
      ref_pb      <= 1'b0;
      postpone    <= 8;
      pullin      <= 8;
      idle_limit  <= 32;
      switch_busy <= 1'b0;
      switch_swap <= 1'b0;
      amap        <= '{32'h0010_0A02, 32'h0908_0706, 32'h0, 32'h0};
    end else begin
      if (apb_psel && apb_penable && apb_pready && apb_pwrite && !apb_pslverr)
        for (int i = 0; i < 4; i++)
          if (apb_paddr[11:2] == REG_AMAP0[11:2] + 10'(i))
            for (int b = 0; b < 4; b++) if (apb_pstrb[b]) amap[i][8*b+:8] <= apb_pwdata[8*b+:8];
      if (apb_psel && apb_penable && apb_pready && apb_pwrite && !apb_pslverr && apb_pstrb[0]) begin
        if (apb_paddr[11:2] == REG_CTRL[11:2]) begin
          ref_en <= apb_pwdata[CTRL_REF_EN];
          ref_pb <= apb_pwdata[CTRL_REF_PB];
        end
        if (apb_paddr[11:2] == REG_REF0[11:2]) begin
          postpone   <= int'(apb_pwdata[3:0]);
          pullin     <= int'(apb_pwdata[7:4]);
          idle_limit <= int'(apb_pwdata[15:8]);
        end
        if (apb_paddr[11:2] == REG_FSP_SWITCH[11:2]) begin
          switch_busy <= 1'b1;
          switch_swap <= 1'b0;
          switch_at   <= cycle;
        end
      end
      if (switch_busy && clkm_ack) begin
        switch_swap <= 1'b1;
        switch_at   <= cycle;
      end else if (switch_busy && switch_swap && cycle > switch_at + 64) begin
        switch_busy <= 1'b0;
      end else if (switch_busy && !switch_swap && cycle > switch_at + SWITCH_LIMIT && phy_freq_req == '0 &&
                   phy_freq_ack == '0 && !clkm_req) begin
        switch_busy <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Accepted work per channel
  // ==========================================================================
  // Every chunk is one RD, WR or MWR command of its channel, so a channel
  // holds work from the AR or AW handshake until the command of its last
  // chunk. A write is answered once its chunks are in the queue, so B does
  // not end it. A read chunk answered without RD (out-of-step recovery)
  // would stay counted, so the read count is cleared whenever no read is
  // outstanding at any port. A column command with no chunk counted for it
  // is counted apart and never takes a channel below zero.
  function automatic void add_chunks(int port, bit write, bit [31:0] addr, int len, int size, int burst);
    mdc_axi_txn txn = new(port, write, 6'd0, addr, len, size, burst);
    longint     region = -1;
    if (txn.proto_err) return;
    for (int n = 0; n <= len; n++) begin
      int        ch;
      bit [ 3:0] bank;
      bit [15:0] row;
      bit [ 5:0] col;
      longint    here = longint'(txn.beat_addr[n]) >> 5;
      if (n == 0 || burst == BURST_FIXED || here != region)
        if (map.decode(longint'(txn.beat_addr[n]), ch, bank, row, col)) begin
          if (write) write_chunks[ch]++;
          else read_chunks[ch]++;
        end
      region = here;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (reads_out[p]) reads_out[p] = 0;
      foreach (read_chunks[c]) begin
        read_chunks[c]  = 0;
        write_chunks[c] = 0;
      end
    end else begin
      map.set_regs(amap[0], amap[1], amap[2], amap[3]);
      for (int p = 0; p < 4; p++) begin
        if (axi_arvalid[p] && axi_arready[p]) begin
          reads_out[p]++;
          add_chunks(p, 1'b0, axi_araddr[32*p+:32], int'(axi_arlen[8*p+:8]), int'(axi_arsize[3*p+:3]),
                     int'(axi_arburst[2*p+:2]));
        end
        if (axi_awvalid[p] && axi_awready[p])
          add_chunks(p, 1'b1, axi_awaddr[32*p+:32], int'(axi_awlen[8*p+:8]), int'(axi_awsize[3*p+:3]),
                     int'(axi_awburst[2*p+:2]));
        if (axi_rvalid[p] && axi_rready[p] && axi_rlast[p]) reads_out[p]--;
      end
      for (int c = 0; c < NUM_CH; c++) begin
        bit [4:0] op;
        op = phy_cmd_op[5*c+:5];
        if (read_chunks[c] > 0 || write_chunks[c] > 0) last_busy[c] = cycle;
        if (phy_cmd_valid[c] && op == MDC_OP_RD) begin
          if (read_chunks[c] > 0) read_chunks[c]--;
          else unmatched++;
        end
        if (phy_cmd_valid[c] && (op == MDC_OP_WR || op == MDC_OP_MWR)) begin
          if (write_chunks[c] > 0) write_chunks[c]--;
          else unmatched++;
        end
      end
      if (reads_out[0] == 0 && reads_out[1] == 0 && reads_out[2] == 0 && reads_out[3] == 0)
        foreach (read_chunks[c]) read_chunks[c] = 0;
    end
  end

  // ==========================================================================
  // Sampling
  // ==========================================================================
  // The slot is sampled between edges, where it shows the command of the
  // next rising edge and the device models still hold the state before it.
  function automatic bit is_traffic(bit [4:0] op);
    return op == MDC_OP_ACT || op == MDC_OP_RD || op == MDC_OP_WR || op == MDC_OP_MWR || op == MDC_OP_PRE;
  endfunction

  function automatic void sample ();
    int slot = int'(cycle % DEPTH);
    bit paired = phy_cmd_valid[0] && phy_cmd_valid[1] && phy_cmd_op[4:0] == MDC_OP_REFAB &&
        phy_cmd_op[9:5] == MDC_OP_REFAB;

    ref_en_rec[slot]   = ref_en && !ref_pb;
    postpone_rec[slot] = postpone;
    pullin_rec[slot]   = pullin;

    for (int c = 0; c < NUM_CH; c++) begin
      chan_rec_t          r;
      mdc_dev_model       d = dev[c];
      bit           [4:0] op = phy_cmd_op[5*c+:5];
      r.valid = phy_cmd_valid[c];
      r.op    = op;
      if (r.valid && is_traffic(op)) last_traffic[c] = cycle;
      if (r.valid) last_command[c] = cycle;
      if (phy_rd_valid[c] || phy_wr_valid[c]) last_traffic[c] = cycle;
      r.check_on = (d != null) && d.ref_check_en && ref_en && !ref_pb;
      r.self_refresh = (d != null) && d.power_state == mdc_dev_model::PS_SELF_REFRESH;
      r.window       = phy_upd_req[c] || phy_upd_ack[c] || phy_train_req[c] || phy_train_start[c] ||
                       phy_train_done[c] || phy_freq_req[c] || phy_freq_ack[c] || phy_init_req[c] ||
                       phy_init_ack[c] || clkm_req || clkm_ack || switch_busy || !rst_n;
      r.opens        = (phy_train_start[c] && !train_start_q[c]) || (phy_upd_ack[c] && !upd_ack_q[c]) ||
                       (phy_freq_req[c] && !freq_req_q[c]) || (phy_init_req[c] && !init_req_q[c]) ||
                       (r.valid && op == MDC_OP_SRE);
      r.idle = cycle - last_busy[c] > idle_limit + SETTLE && cycle - last_command[c] > idle_limit + SETTLE &&
               cycle - last_traffic[c] > idle_limit + DATA_SETTLE;
      if (d != null && d.tset[d.active_sp] != null && r.valid && !paired) begin
        if (op == MDC_OP_REFAB) wait_until[c] = cycle + longint'(d.tset[d.active_sp].trfcab);
        if (op == MDC_OP_SRX) wait_until[c] = cycle + longint'(d.tset[d.active_sp].txsr);
      end
      train_start_q[c] = phy_train_start[c];
      upd_ack_q[c] = phy_upd_ack[c];
      freq_req_q[c] = phy_freq_req[c];
      init_req_q[c] = phy_init_req[c];
      rec[c][slot].ch = r;
      rec[c][slot].due = (d != null) ? d.ref_due : 0;
      rec[c][slot].issued = (d != null) ? d.ref_issued : 0;
      rec[c][slot].wait_until = wait_until[c];
      if (r.check_on) seen_on = 1'b1;
    end

    if (paired) pairs++;
    else if ((phy_cmd_valid[0] && phy_cmd_op[4:0] == MDC_OP_REFAB) ||
             (phy_cmd_valid[1] && phy_cmd_op[9:5] == MDC_OP_REFAB)) begin
      int lone = (phy_cmd_valid[0] && phy_cmd_op[4:0] == MDC_OP_REFAB) ? 0 : 1;
      candidates.push_back(cycle);
      if (rec[lone][slot].ch.check_on && last_lone[1-lone] >= 0 && cycle - last_lone[1-lone] <= 64)
        near_splits++;
      last_lone[lone] = cycle;
    end
  endfunction

  // ==========================================================================
  // Judgement of a lone REFAB
  // ==========================================================================
  function automatic int slot_of(longint at);
    return int'(at % DEPTH);
  endfunction

  // Debt of a channel at cycle at, at most the block's own: dues counted
  // MARGIN cycles early, refreshes counted up to cycle upto
  function automatic longint debt_of(int c, longint at, longint upto);
    return rec[c][slot_of(at-MARGIN)].due - rec[c][slot_of(upto)].issued;
  endfunction

  // A channel whose state cannot be told from the ports around cycle m is
  // left unchecked: engine off, self-refresh, inside or preparing a window.
  function automatic bit clear_of_windows(int c, longint m, longint upto);
    for (longint k = m - MARGIN; k <= m; k++) begin
      chan_rec_t r = rec[c][slot_of(k)].ch;
      if (!r.check_on || r.self_refresh || r.window || !ref_en_rec[slot_of(k)]) return 1'b0;
    end
    for (longint k = m - MARGIN; k <= upto; k++) begin
      chan_rec_t r = rec[c][slot_of(k)].ch;
      if (r.opens || r.self_refresh) return 1'b0;
      if (r.valid && (r.op == MDC_OP_SRX || r.op == MDC_OP_SRE)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void judge(longint n, longint upto);
    int lone = (rec[0][slot_of(n)].ch.valid && rec[0][slot_of(n)].ch.op == MDC_OP_REFAB) ? 0 : 1;
    int other = 1 - lone;
    longint m = n - 1;
    longint debt_lone;
    longint debt_other;
    int limit = postpone_rec[slot_of(m)];
    int floor_debt = -pullin_rec[slot_of(m)];
    bit lone_at_deadline;
    bit other_at_deadline;
    bit lone_can;
    bit other_can;
    chan_rec_t prior;

    if (m - MARGIN < 0 || n - (cycle - DEPTH + 1) < MARGIN + 1 || !clear_of_windows(
            0, m, upto
        ) || !clear_of_windows(
            1, m, upto
        )) begin
      lone_unchecked++;
      return;
    end
    lone_checked++;

    // Refreshes issued before cycle n
    debt_lone = debt_of(lone, m, n);
    debt_other = debt_of(other, m, n);
    lone_at_deadline = debt_lone >= longint'((limit > 1) ? limit : 1);
    other_at_deadline = debt_other >= longint'((limit > 1) ? limit : 1);
    lone_can = debt_lone > floor_debt &&
        (debt_lone > 0 || rec[lone][slot_of(m)].ch.idle || other_at_deadline);
    other_can = debt_other > floor_debt &&
        (debt_other > 0 || rec[other][slot_of(m)].ch.idle || lone_at_deadline);
    if (!(lone_can && other_can)) begin
      lone_allowed++;
      return;
    end

    // Wait after a lone REFAB or SRX of the other channel. The lone refresh
    // may be at its deadline through bank age or headroom, which the ports
    // do not show, so the other channel is taken as unable to join it.
    if (m < rec[other][slot_of(m)].wait_until + WAIT_SLACK) begin
      lone_waiting++;
      return;
    end

    // A maintenance command of the other channel in cycle n-1 excepts the split
    prior = rec[other][slot_of(m)].ch;
    if (MAINT_EXCEPT && prior.valid && !is_traffic(
            prior.op
        ) && prior.op != MDC_OP_REFAB && prior.op != MDC_OP_REFPB) begin
      lone_excepted++;
      $display(
          "NOTE aligned refresh: channel %0d REFAB alone at cycle %0d after %s of channel %0d, the exception of section 12.7",
          lone, n, mdc_dev_model::op_name(prior.op), other);
      return;
    end

    violations++;
    $display(
        "FAIL aligned refresh: channel %0d REFAB alone at cycle %0d while both channels could join in cycle %0d (debt %0d and %0d of channels %0d and %0d at least, POSTPONE %0d, PULLIN %0d, idle %0d and %0d), Interface Specification section 12.7",
        lone, n, m, debt_lone, debt_other, lone, other, limit, -floor_debt, rec[lone][slot_of(m
        )].ch.idle, rec[other][slot_of(m)].ch.idle);
    $fatal(1, "aligned refresh split at cycle %0d", n);
  endfunction

  always @(negedge clk) begin
    sample ();
    while (candidates.size() > 0 && candidates[0] + DECIDE <= cycle)
    judge(candidates.pop_front(), cycle);
    cycle++;
  end

  // Judge what is left with the cycles seen so far and print the counts
  function automatic int finish();
    while (candidates.size() > 0) judge(candidates.pop_front(), cycle - 1);
    if (seen_on) begin
      $display(
          "RESULT aligned refresh (section 12.7): %0d REFAB pairs, %0d lone REFABs checked (%0d allowed, %0d in the wait of the other channel, %0d excepted, %0d splits), %0d not checked",
          pairs, lone_checked, lone_allowed, lone_waiting, lone_excepted, violations, lone_unchecked);
      $display(
          "RESULT aligned refresh: %0d lone REFABs within 64 cycles after a lone REFAB of the other channel, %0d column commands with no accepted chunk",
          near_splits, unmatched);
    end
    return violations;
  endfunction

endmodule
