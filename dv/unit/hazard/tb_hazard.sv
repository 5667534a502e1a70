// ============================================================================
// tb_hazard.sv : hazard tracker and QoS arbiter unit testbench
// ============================================================================

module tb_hazard;

  `include "mdc_defs.vh"

  localparam int NP = 4;
  localparam int NREQ = 8;
  localparam int MAX_CYCLES = 200000;
  localparam int TRAFFIC = 20000;

  // --------------------------------------------------------------------------
  // Clock, reset and watchdog
  // --------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  int   cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // --------------------------------------------------------------------------
  // Design under test
  // --------------------------------------------------------------------------
  logic [  3:0] fe_rd_valid;
  logic [  3:0] fe_rd_ready;
  logic [ 27:0] fe_rd_bslot;
  logic [ 15:0] fe_rd_bank;
  logic [ 63:0] fe_rd_row;
  logic [ 23:0] fe_rd_col;
  logic [  3:0] fe_wr_valid;
  logic [  3:0] fe_wr_ready;
  logic [ 27:0] fe_wr_bslot;
  logic [ 15:0] fe_wr_bank;
  logic [ 63:0] fe_wr_row;
  logic [ 23:0] fe_wr_col;
  logic [  3:0] fe_wr_masked;

  logic [  3:0] hz_rd_valid;
  logic [ 27:0] hz_rd_bslot;
  logic [103:0] hz_rd_caddr;
  logic [  3:0] hz_wr_valid;
  logic [ 27:0] hz_wr_bslot;
  logic [103:0] hz_wr_caddr;
  logic [  3:0] hz_wr_masked;
  logic [  3:0] arb_rd_take;
  logic [  3:0] arb_wr_take;
  logic         hz_chunk_pend;

  logic         ins_valid;
  logic         ins_write;
  logic [  1:0] ins_port;
  logic [  6:0] ins_bslot;
  logic [  3:0] ins_bank;
  logic [ 15:0] ins_row;
  logic [  5:0] ins_col;
  logic         ins_masked;
  logic         txq_acc_rd;
  logic         txq_acc_urg;
  logic         txq_acc_wr;
  logic         urgent_active;
  logic [127:0] cfg_qos;

  mdc_hazard u_hazard (
      .clk         (clk),
      .rst_n       (rst_n),
      .fe_rd_valid (fe_rd_valid),
      .fe_rd_ready (fe_rd_ready),
      .fe_rd_bslot (fe_rd_bslot),
      .fe_rd_bank  (fe_rd_bank),
      .fe_rd_row   (fe_rd_row),
      .fe_rd_col   (fe_rd_col),
      .fe_wr_valid (fe_wr_valid),
      .fe_wr_ready (fe_wr_ready),
      .fe_wr_bslot (fe_wr_bslot),
      .fe_wr_bank  (fe_wr_bank),
      .fe_wr_row   (fe_wr_row),
      .fe_wr_col   (fe_wr_col),
      .fe_wr_masked(fe_wr_masked),
      .hz_rd_valid (hz_rd_valid),
      .hz_rd_bslot (hz_rd_bslot),
      .hz_rd_caddr (hz_rd_caddr),
      .hz_wr_valid (hz_wr_valid),
      .hz_wr_bslot (hz_wr_bslot),
      .hz_wr_caddr (hz_wr_caddr),
      .hz_wr_masked(hz_wr_masked),
      .arb_rd_take (arb_rd_take),
      .arb_wr_take (arb_wr_take),
      .hz_chunk_pend(hz_chunk_pend)
  );

  mdc_qos_arb u_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_qos      (cfg_qos),
      .urgent_active(urgent_active),
      .hz_rd_valid  (hz_rd_valid),
      .hz_rd_bslot  (hz_rd_bslot),
      .hz_rd_caddr  (hz_rd_caddr),
      .hz_wr_valid  (hz_wr_valid),
      .hz_wr_bslot  (hz_wr_bslot),
      .hz_wr_caddr  (hz_wr_caddr),
      .hz_wr_masked (hz_wr_masked),
      .arb_rd_take  (arb_rd_take),
      .arb_wr_take  (arb_wr_take),
      .ins_valid    (ins_valid),
      .ins_write    (ins_write),
      .ins_port     (ins_port),
      .ins_bslot    (ins_bslot),
      .ins_bank     (ins_bank),
      .ins_row      (ins_row),
      .ins_col      (ins_col),
      .ins_masked   (ins_masked),
      .txq_acc_rd   (txq_acc_rd),
      .txq_acc_urg  (txq_acc_urg),
      .txq_acc_wr   (txq_acc_wr)
  );

  // --------------------------------------------------------------------------
  // Stimulus settings
  // --------------------------------------------------------------------------
  int seed;
  int offer_pct;
  int acc_pct;
  int addr_span;
  bit traffic_on;
  bit force_admit;

  int rd_slots[NP];
  int wr_slots[NP];
  int rate[NP];
  int depth[NP];
  int age_limit[NP];

  // --------------------------------------------------------------------------
  // Front-end models: slot pools and offers
  // --------------------------------------------------------------------------
  bit rd_busy[NP][128];
  bit wr_busy[NP][32];
  int wr_free_at[NP][32];
  int rd_free_at[NP][128];

  typedef struct {
    logic [6:0]  bslot;
    logic [25:0] caddr;
    logic        masked;
    int          cycle;
    bit          write;
  } chunk_t;

  chunk_t        offer_rd     [NP];
  chunk_t        offer_wr     [NP];
  bit            rd_taken     [NP];
  bit            wr_taken     [NP];
  bit            hold_writes;
  bit            inject_rd_on [NP];
  bit            inject_wr_on [NP];
  logic   [25:0] inject_caddr;

  function automatic logic [25:0] random_caddr();
    logic [25:0] caddr;
    int pick;
    pick = $urandom_range(addr_span - 1);
    caddr = '0;
    caddr[25:22] = 4'(pick % 2);
    caddr[21:6] = 16'((pick / 2) % 2);
    caddr[5:0] = 6'(pick / 4);
    return caddr;
  endfunction

  function automatic int free_slot(input bit write, input int port);
    int start;
    int count;
    count = write ? wr_slots[port] : rd_slots[port];
    start = $urandom_range(count - 1);
    for (int i = 0; i < count; i++) begin
      int s;
      s = (start + i) % count;
      if (write ? !wr_busy[port][s] : !rd_busy[port][s]) return s;
    end
    return -1;
  endfunction

  // --------------------------------------------------------------------------
  // Reference model of the ordering rules
  // --------------------------------------------------------------------------
  chunk_t waiting           [  NP] [2][$];
  chunk_t pooled            [int];
  int     accepted;
  int     inserted;
  int     masked_clear_hits;
  int     held_now;
  int     held_delayed;
  int     pend_cycles [2];

  // Independent arbiter state
  int     bucket            [  NP];
  bit     granted_last      [  NP];
  int     waited            [NREQ];
  int     audio_wait        [   2];
  int     audio_wait_max;
  int     aged_grants;
  int     urgent_grants;
  int     untokened_grants;

  function automatic int pool_index(input int port, input int bslot);
    return int'(MDC_PORT_WPOOL_BASE[8*port+:8]) + bslot;
  endfunction

  function automatic bit req_admitted(input int k);
    if (k % 2 == 1) return txq_acc_wr;
    if (k / 2 == 2 && urgent_active) return txq_acc_urg;
    return txq_acc_rd;
  endfunction

  function automatic bit req_offered(input int k);
    return (k % 2 == 1) ? hz_wr_valid[k/2] : hz_rd_valid[k/2];
  endfunction

  function automatic bit req_taken(input int k);
    return (k % 2 == 1) ? arb_wr_take[k/2] : arb_rd_take[k/2];
  endfunction

  // An age limit of 0 disables aging
  function automatic bit model_aged(input int k);
    return age_limit[k/2] != 0 && waited[k] > age_limit[k/2];
  endfunction

  function automatic bit model_tokens(input int port);
    return (bucket[port] - (granted_last[port] ? 256 : 0)) >= 256;
  endfunction

  // --------------------------------------------------------------------------
  // Checks at every clock edge, sampled hits_before the edge updates
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      check_pending();
      check_accepts();
      check_insert();
      check_priority();
      update_arbiter_model();
      count_masked_clear();
    end
  end

  // The held term shows the tracker and arbiter as they were one cycle ago
  task automatic check_pending();
    if (hz_chunk_pend != (held_delayed != 0)) begin
      $fatal(1, "hz_chunk_pend %0d with %0d chunks held in the cycle before", hz_chunk_pend,
             held_delayed);
    end
    pend_cycles[hz_chunk_pend]++;
    held_delayed = held_now;
  endtask

  task automatic check_accepts();
    for (int p = 0; p < NP; p++) begin
      if (fe_rd_valid[p] && fe_rd_ready[p]) begin
        chunk_t c;
        rd_taken[p] = 1;
        c = offer_rd[p];
        c.cycle = cycle;
        waiting[p][0].push_back(c);
        accepted++;
        held_now++;
      end
      if (fe_wr_valid[p] && fe_wr_ready[p]) begin
        chunk_t c;
        int index;
        wr_taken[p] = 1;
        c = offer_wr[p];
        c.cycle = cycle;
        index = pool_index(p, int'(c.bslot));
        if (pooled.exists(index)) $fatal(1, "pool index %0d entered twice", index);
        pooled[index] = c;
        waiting[p][1].push_back(c);
        accepted++;
        held_now++;
      end
    end
    if ($countones(fe_rd_ready) > 1 || $countones(fe_wr_ready) > 1) begin
      $fatal(1, "more than one read or write accepted in a cycle");
    end
  endtask

  task automatic check_insert();
    chunk_t expect_c;
    int dir;
    int port;
    logic [25:0] caddr;
    if (!ins_valid) return;
    port  = int'(ins_port);
    dir   = ins_write ? 1 : 0;
    caddr = {ins_bank, ins_row, ins_col};

    // admission
    if (ins_write && !txq_acc_wr) $fatal(1, "write inserted without txq_acc_wr");
    if (!ins_write && port == 2 && urgent_active && !txq_acc_urg) begin
      $fatal(1, "urgent read inserted without txq_acc_urg");
    end
    if (!ins_write && !(port == 2 && urgent_active) && !txq_acc_rd) begin
      $fatal(1, "read inserted without txq_acc_rd");
    end

    // per-port, per-direction order, nothing lost or duplicated
    if (waiting[port][dir].size() == 0) begin
      $fatal(1, "insert of port %0d dir %0d with nothing waiting", port, dir);
    end
    expect_c = waiting[port][dir].pop_front();
    if (expect_c.bslot != ins_bslot || expect_c.caddr != caddr ||
        (ins_write && expect_c.masked != ins_masked)) begin
      $fatal(1, "port %0d dir %0d out of order: slot %0d addr %h, expected slot %0d addr %h", port,
             dir, ins_bslot, caddr, expect_c.bslot, expect_c.caddr);
    end

    // every older pooled write to the address must already be in the queue
    foreach (pooled[index]) begin
      if (pooled[index].caddr == caddr && pooled[index].cycle < expect_c.cycle &&
          !(ins_write && index == pool_index(
              port, int'(ins_bslot)
          ))) begin
        $fatal(1, "port %0d %s to %h passed pooled write %0d accepted at %0d", port,
               ins_write ? "write" : "read", caddr, index, pooled[index].cycle);
      end
    end

    if (ins_write) begin
      int index;
      index = pool_index(port, int'(ins_bslot));
      pooled.delete(index);
      wr_free_at[port][int'(ins_bslot)] = cycle + 2 + $urandom_range(12);
    end else begin
      rd_free_at[port][int'(ins_bslot)] = cycle + 1 + $urandom_range(20);
    end
    inserted++;
    held_now--;
  endtask

  // Priority and work conservation from the model's ages, urgency and tokens
  task automatic check_priority();
    bit cand[NREQ];
    bit any_cand;
    bit any_aged;
    bit any_urgent;
    bit any_tokens;
    int granted;
    granted = -1;
    any_cand = 0;
    any_aged = 0;
    any_urgent = 0;
    any_tokens = 0;
    for (int k = 0; k < NREQ; k++) begin
      cand[k] = req_offered(k) && req_admitted(k);
      if (req_taken(k)) begin
        if (granted >= 0) $fatal(1, "two grants in one cycle");
        granted = k;
        if (!cand[k]) $fatal(1, "grant to requester %0d that was not a candidate", k);
      end
      if (cand[k]) begin
        any_cand = 1;
        if (model_aged(k)) any_aged = 1;
        if (k == 4 && urgent_active) any_urgent = 1;
        if (model_tokens(k / 2)) any_tokens = 1;
      end
    end
    if (any_cand && granted < 0) $fatal(1, "candidate waiting and no grant");
    if (granted < 0) return;
    if (ins_valid != 1'b1 || ins_port != 2'(granted / 2) || ins_write != (granted % 2 == 1)) begin
      $fatal(1, "insert does not match the grant");
    end
    if (any_aged) begin
      if (!model_aged(granted)) begin
        $fatal(1, "grant to %0d while an aged head waits", granted);
      end
      aged_grants++;
    end else if (any_urgent) begin
      if (granted != 4) $fatal(1, "grant to %0d while an urgent display read waits", granted);
      urgent_grants++;
    end else if (any_tokens) begin
      if (!model_tokens(granted / 2)) begin
        $fatal(1, "grant to %0d without tokens while a port with tokens waits", granted);
      end
    end else begin
      untokened_grants++;
    end
  endtask

  task automatic update_arbiter_model();
    for (int p = 0; p < NP; p++) begin
      int filled;
      bit busy = req_offered(2 * p) || req_offered(2 * p + 1);
      filled = bucket[p] + rate[p];
      if (!busy && filled > depth[p] * 256) filled = depth[p] * 256;
      if (filled > 65535) filled = 65535;
      if (granted_last[p]) filled = (filled >= 256) ? filled - 256 : 0;
      bucket[p]       = filled;
      granted_last[p] = arb_rd_take[p] || arb_wr_take[p];
    end
    for (int k = 0; k < NREQ; k++) begin
      if (req_offered(k) && !req_taken(k)) waited[k]++;
      else waited[k] = 0;
    end

    // audio port: cycles offered and admitted without a grant
    for (int d = 0; d < 2; d++) begin
      int k;
      k = 6 + d;
      if (req_offered(k) && req_admitted(k) && !req_taken(k)) audio_wait[d]++;
      else if (!req_offered(k) || req_taken(k)) audio_wait[d] = 0;
      if (audio_wait[d] > audio_wait_max) audio_wait_max = audio_wait[d];
      if (audio_wait[d] > age_limit[3] + NREQ + 2) begin
        $fatal(1, "audio %s head waited %0d admitted cycles, limit %0d",
               (d == 1) ? "write" : "read", audio_wait[d], age_limit[3]);
      end
    end
  endtask

  // The clear of the same cycle must hide the entry from a search
  task automatic count_masked_clear();
    int index;
    if (!u_hazard.hz_clr_valid_q) return;
    index = int'(u_hazard.hz_clr_idx_q);
    if (u_hazard.hz_rd_s_valid && u_hazard.hz_pool_caddr_q[index] == u_hazard.hz_rd_s_caddr) begin
      masked_clear_hits++;
    end
    if (u_hazard.hz_wr_s_valid && u_hazard.hz_pool_caddr_q[index] == u_hazard.hz_wr_s_caddr) begin
      masked_clear_hits++;
    end
  endtask

  // --------------------------------------------------------------------------
  // Drivers, updated away from the sampling edge
  // --------------------------------------------------------------------------
  task automatic drive_offers();
    for (int p = 0; p < NP; p++) begin
      // retire offers that were accepted at the last edge
      if (rd_taken[p]) fe_rd_valid[p] = 1'b0;
      if (wr_taken[p]) fe_wr_valid[p] = 1'b0;
      rd_taken[p] = 0;
      wr_taken[p] = 0;

      for (int s = 0; s < rd_slots[p]; s++) begin
        if (rd_busy[p][s] && rd_free_at[p][s] != 0 && rd_free_at[p][s] <= cycle) begin
          rd_busy[p][s]    = 0;
          rd_free_at[p][s] = 0;
        end
      end
      for (int s = 0; s < wr_slots[p]; s++) begin
        if (wr_busy[p][s] && wr_free_at[p][s] != 0 && wr_free_at[p][s] <= cycle) begin
          wr_busy[p][s]    = 0;
          wr_free_at[p][s] = 0;
        end
      end

      if (!fe_rd_valid[p] && (inject_rd_on[p] || (traffic_on && $urandom_range(
              99
          ) < offer_pct))) begin
        int s;
        s = free_slot(0, p);
        if (s >= 0) begin
          rd_busy[p][s]      = 1;
          offer_rd[p].bslot  = 7'(s);
          offer_rd[p].caddr  = inject_rd_on[p] ? inject_caddr : random_caddr();
          inject_rd_on[p]    = 0;
          offer_rd[p].masked = 1'b0;
          offer_rd[p].write  = 0;
          fe_rd_valid[p]     = 1'b1;
        end
      end
      if (!fe_wr_valid[p] && (inject_wr_on[p] || (traffic_on && $urandom_range(
              99
          ) < offer_pct))) begin
        int s;
        s = free_slot(1, p);
        if (s >= 0) begin
          wr_busy[p][s]      = 1;
          offer_wr[p].bslot  = 7'(s);
          offer_wr[p].caddr  = inject_wr_on[p] ? inject_caddr : random_caddr();
          inject_wr_on[p]    = 0;
          offer_wr[p].masked = 1'($urandom_range(1));
          offer_wr[p].write  = 1;
          fe_wr_valid[p]     = 1'b1;
        end
      end

      fe_rd_bslot[7*p+:7] = offer_rd[p].bslot;
      fe_rd_bank[4*p+:4]  = offer_rd[p].caddr[25:22];
      fe_rd_row[16*p+:16] = offer_rd[p].caddr[21:6];
      fe_rd_col[6*p+:6]   = offer_rd[p].caddr[5:0];
      fe_wr_bslot[7*p+:7] = offer_wr[p].bslot;
      fe_wr_bank[4*p+:4]  = offer_wr[p].caddr[25:22];
      fe_wr_row[16*p+:16] = offer_wr[p].caddr[21:6];
      fe_wr_col[6*p+:6]   = offer_wr[p].caddr[5:0];
      fe_wr_masked[p]     = offer_wr[p].masked;
    end

    if (force_admit) begin
      txq_acc_rd  = 1'b1;
      txq_acc_urg = 1'b1;
      txq_acc_wr  = 1'b1;
    end else if (hold_writes) begin
      txq_acc_rd  = 1'b1;
      txq_acc_urg = 1'b1;
      txq_acc_wr  = 1'b0;
    end else begin
      txq_acc_rd  = ($urandom_range(99) < acc_pct);
      txq_acc_urg = txq_acc_rd || ($urandom_range(99) < 50);
      txq_acc_wr  = ($urandom_range(99) < acc_pct);
    end
    if ($urandom_range(199) == 0) urgent_active = !urgent_active;
  endtask

  always @(negedge clk) begin
    if (rst_n) drive_offers();
  end

  // --------------------------------------------------------------------------
  // Reset of the testbench state, mirrored from the design reset
  // --------------------------------------------------------------------------
  task automatic clear_model();
    for (int p = 0; p < NP; p++) begin
      for (int s = 0; s < 128; s++) begin
        rd_busy[p][s]    = 0;
        rd_free_at[p][s] = 0;
      end
      for (int s = 0; s < 32; s++) begin
        wr_busy[p][s]    = 0;
        wr_free_at[p][s] = 0;
      end
      waiting[p][0].delete();
      waiting[p][1].delete();
      bucket[p]       = 0;
      granted_last[p] = 0;
      rd_taken[p]     = 0;
      wr_taken[p]     = 0;
      inject_rd_on[p] = 0;
      inject_wr_on[p] = 0;
    end
    hold_writes  = 0;
    held_now     = 0;
    held_delayed = 0;
    for (int k = 0; k < NREQ; k++) waited[k] = 0;
    audio_wait[0] = 0;
    audio_wait[1] = 0;
    pooled.delete();
    fe_rd_valid  = '0;
    fe_wr_valid  = '0;
    fe_rd_bslot  = '0;
    fe_rd_bank   = '0;
    fe_rd_row    = '0;
    fe_rd_col    = '0;
    fe_wr_bslot  = '0;
    fe_wr_bank   = '0;
    fe_wr_row    = '0;
    fe_wr_col    = '0;
    fe_wr_masked = '0;
  endtask

  task automatic apply_reset(input int cycles);
    rst_n = 1'b0;
    clear_model();
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic drain();
    int limit;
    traffic_on = 0;
    force_admit = 1;
    limit = cycle + 5000;
    while (cycle < limit) begin
      bit empty;
      @(posedge clk);
      empty = (fe_rd_valid == 0) && (fe_wr_valid == 0) && (pooled.size() == 0);
      for (int p = 0; p < NP; p++) begin
        if (waiting[p][0].size() != 0 || waiting[p][1].size() != 0) empty = 0;
      end
      if (empty) return;
    end
    $fatal(1, "chunks left after drain: accepted %0d inserted %0d", accepted, inserted);
  endtask

  // --------------------------------------------------------------------------
  // Directed case: a read accepted in the cycle its write dependency is taken
  // --------------------------------------------------------------------------
  task automatic directed_clear_race();
    int hits_before;
    traffic_on  = 0;
    force_admit = 0;
    hits_before = masked_clear_hits;

    // hold writes out of the queue and pool one write on port 0
    @(posedge clk);
    inject_caddr    = 26'h0000041;
    hold_writes     = 1;
    inject_wr_on[0] = 1;
    repeat (6) @(posedge clk);
    if (pooled.size() != 1) $fatal(1, "directed write was not pooled");

    // admit the write and offer a read to its address in the same cycle
    inject_rd_on[1] = 1;
    hold_writes     = 0;
    force_admit     = 1;
    repeat (20) @(posedge clk);
    if (masked_clear_hits == hits_before) $fatal(1, "clear race case did not occur");
    force_admit = 0;
  endtask

  // --------------------------------------------------------------------------
  // Main sequence
  // --------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle             = 0;
    accepted          = 0;
    inserted          = 0;
    masked_clear_hits = 0;
    pend_cycles       = '{0, 0};
    audio_wait_max    = 0;
    aged_grants       = 0;
    urgent_grants     = 0;
    untokened_grants  = 0;
    traffic_on        = 0;
    force_admit       = 0;
    urgent_active     = 1'b0;
    txq_acc_rd        = 1'b0;
    txq_acc_urg       = 1'b0;
    txq_acc_wr        = 1'b0;
    offer_pct         = 40 + $urandom_range(50);
    acc_pct           = 50 + $urandom_range(40);
    addr_span         = 4 + $urandom_range(4);

    for (int p = 0; p < NP; p++) begin
      rd_slots[p]  = int'(MDC_PORT_RD_SLOTS[8*p+:8]);
      wr_slots[p]  = int'(MDC_PORT_WR_SLOTS[8*p+:8]);
      rate[p]      = 64 + $urandom_range(191);
      depth[p]     = 1 + $urandom_range(7);
      age_limit[p] = 32 + $urandom_range(200);
    end

    // the NPU port without aging, and a slow audio bucket, so that its heads
    // are served by aging
    age_limit[1] = 0;
    rate[3]      = 1 + $urandom_range(15);
    depth[3]     = 1;
    age_limit[3] = 16 + $urandom_range(48);
    for (int p = 0; p < NP; p++) begin
      cfg_qos[32*p+:32] = {16'(age_limit[p]), 8'(depth[p]), 8'(rate[p])};
    end
    $display("seed %0d offer %0d%% admit %0d%% addresses %0d audio age limit %0d", seed, offer_pct,
             acc_pct, addr_span, age_limit[3]);

    // first phase, reset dropped in mid-traffic
    apply_reset(3);
    traffic_on = 1;
    repeat (2000 + $urandom_range(1000)) @(posedge clk);
    @(negedge clk);
    apply_reset(2);

    // offer in the first cycle after reset
    traffic_on = 1;
    repeat (TRAFFIC) @(posedge clk);
    drain();

    directed_clear_race();
    drain();

    $display("accepted %0d inserted %0d clear races %0d audio wait max %0d", accepted, inserted,
             masked_clear_hits, audio_wait_max);
    $display("grants: aged %0d urgent %0d without tokens %0d", aged_grants, urgent_grants,
             untokened_grants);
    $display("held term: %0d cycles set, %0d clear", pend_cycles[1], pend_cycles[0]);
    if (aged_grants == 0 || urgent_grants == 0 || untokened_grants == 0) begin
      $fatal(1, "a grant tier was never exercised");
    end
    if (pend_cycles[0] == 0 || pend_cycles[1] == 0) $fatal(1, "the held term never changed");
    $display("PASS tb_hazard seed %0d", seed);
    $finish;
  end

endmodule
