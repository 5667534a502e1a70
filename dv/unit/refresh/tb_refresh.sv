// ============================================================================
// tb_refresh.sv : refresh engine unit testbench
// ============================================================================

module tb_refresh;

  `include "mdc_defs.vh"
  `include "mdc_regmap.vh"

  localparam longint WATCHDOG = 3000000;

  // ==========================================================================
  // Clock, reset and cycle count
  // ==========================================================================

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cyc = 0;
  int     seed;
  bit     trace;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG) $fatal(1, "watchdog: run passed %0d cycles", WATCHDOG);
  end

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic [31:0] cfg_ctrl;
  logic [31:0] cfg_ref0;
  logic [31:0] cfg_ref1;
  logic [31:0] cfg_ref_rate;
  logic [11:0] tset_tick;
  logic [11:0] tset_refiab;
  logic [11:0] tset_refipb;
  logic        init_done;
  logic        chan_idle;
  logic        port_chunk_pend;
  logic        pair_on = 1'b0;
  logic        pair_want = 1'b0;
  logic        pair_force = 1'b0;
  logic [15:0] txq_bank_work;
  logic [15:0] sched_bank_open;
  logic        slot_valid;
  logic [ 4:0] slot_op;
  logic [ 3:0] slot_bank;
  logic        slot_ap;
  logic        slot_maint;
  logic [ 1:0] slot_mreq;
  logic        pick_valid;
  logic [ 4:0] pick_op;
  logic [ 3:0] pick_bank;
  logic        pick_ap;
  wire         mreq_valid;
  wire  [ 4:0] mreq_op;
  wire  [ 3:0] mreq_bank;
  wire  [ 7:0] mreq_mra;
  wire  [ 7:0] mreq_mrop;
  wire         mreq_force;
  wire  [15:0] mreq_banks;
  logic        mreq_grant;
  logic        mrr_valid;
  logic [ 1:0] mrr_mreq;
  logic [ 7:0] mrr_data;
  logic        mrr_err;
  logic        ref_prep_req;
  logic [ 7:0] ref_prep_win;
  logic        ref_prep_open;
  wire         ref_prep_done;
  wire  [ 2:0] st_temp_code;
  wire         ev_temp_high;
  wire         st_ref_unmet;
  wire         ev_ref_unmet;
  logic [31:0] cfg_maint_win;
  logic [11:0] tset_trfcab;
  logic [11:0] tset_trfcpb;
  logic [ 7:0] tset_trpab;
  logic [ 7:0] tset_trppb;
  logic [ 7:0] tset_tpbr2pbr;
  logic [ 7:0] tset_tppd;
  logic [ 7:0] tset_tmrd;
  logic [ 7:0] tset_tzqlat;
  logic [ 7:0] tset_tcke;
  logic [ 7:0] tset_txp;
  logic [11:0] tset_txsr;
  logic [31:0] cfg_txq;
  logic [31:0] cfg_sched0;
  logic [ 7:0] tset_trcd;
  logic [ 7:0] tset_tras;
  logic [ 7:0] tset_trc;
  logic [ 7:0] tset_trrd;
  logic [ 7:0] tset_tfaw;
  logic [ 7:0] tset_tccdl;
  logic [ 7:0] tset_trtw;
  logic [ 7:0] tset_twtrl;
  logic [ 7:0] tset_trtp;
  logic [ 7:0] tset_twtp;
  logic [ 7:0] tset_trdaact;
  logic [ 7:0] tset_twraact;
  logic [ 7:0] tset_tpbr2act;
  logic [ 3:0] tset_rwin;
  logic [ 1:0] tset_caact;
  logic [ 1:0] tset_cacol;
  logic [ 1:0] tset_capre;
  logic [ 1:0] tset_caref;
  wire         st_prog_unmet;
  wire         ev_prog_unmet;

  // Refresh tick as the top level makes it: TICK cycles from reset, and a
  // shorter period ends the running tick at once
  logic [11:0] tick_cnt;
  logic        ref_tick;
  wire  [11:0] tick_last = (tset_tick == 12'd0) ? 12'd0 : tset_tick - 12'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_cnt <= 12'd0;
      ref_tick <= 1'b0;
    end else if (tick_cnt >= tick_last) begin
      tick_cnt <= 12'd0;
      ref_tick <= 1'b1;
    end else begin
      tick_cnt <= tick_cnt + 12'd1;
      ref_tick <= 1'b0;
    end
  end

  mdc_refresh u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_ctrl       (cfg_ctrl),
      .cfg_ref0       (cfg_ref0),
      .cfg_ref1       (cfg_ref1),
      .cfg_ref_rate   (cfg_ref_rate),
      .cfg_maint_win  (cfg_maint_win),
      .ref_tick       (ref_tick),
      .tset_refiab    (tset_refiab),
      .tset_refipb    (tset_refipb),
      .tset_tick      (tset_tick),
      .tset_trfcab    (tset_trfcab),
      .tset_trfcpb    (tset_trfcpb),
      .tset_trpab     (tset_trpab),
      .tset_trppb     (tset_trppb),
      .tset_tpbr2pbr  (tset_tpbr2pbr),
      .init_done      (init_done),
      .tset_tppd      (tset_tppd),
      .tset_tmrd      (tset_tmrd),
      .tset_tzqlat    (tset_tzqlat),
      .tset_tcke      (tset_tcke),
      .tset_txp       (tset_txp),
      .tset_txsr      (tset_txsr),
      .cfg_txq        (cfg_txq),
      .cfg_sched0     (cfg_sched0),
      .tset_trcd      (tset_trcd),
      .tset_tras      (tset_tras),
      .tset_trc       (tset_trc),
      .tset_trrd      (tset_trrd),
      .tset_tfaw      (tset_tfaw),
      .tset_tccdl     (tset_tccdl),
      .tset_trtw      (tset_trtw),
      .tset_twtrl     (tset_twtrl),
      .tset_trtp      (tset_trtp),
      .tset_twtp      (tset_twtp),
      .tset_trdaact   (tset_trdaact),
      .tset_twraact   (tset_twraact),
      .tset_tpbr2act  (tset_tpbr2act),
      .tset_rwin      (tset_rwin),
      .tset_caact     (tset_caact),
      .tset_cacol     (tset_cacol),
      .tset_capre     (tset_capre),
      .tset_caref     (tset_caref),
      .chan_idle      (chan_idle),
      .port_chunk_pend(port_chunk_pend),
      .txq_bank_work  (txq_bank_work),
      .sched_bank_open(sched_bank_open),
      .slot_valid     (slot_valid),
      .slot_op        (slot_op),
      .slot_bank      (slot_bank),
      .slot_ap        (slot_ap),
      .slot_maint     (slot_maint),
      .slot_mreq      (slot_mreq),
      .ab_ready_q     (1'b1),
      .pwr_awake      (1'b1),
      .tm_refab_ok    (1'b1),
      .mreq_valid     (mreq_valid),
      .mreq_op        (mreq_op),
      .mreq_bank      (mreq_bank),
      .mreq_mra       (mreq_mra),
      .mreq_mrop      (mreq_mrop),
      .mreq_force     (mreq_force),
      .mreq_banks     (mreq_banks),
      .mreq_want      (),
      .ab_want        (),
      .ab_force       (),
      .ab_ready       (),
      .ab_join_ok     (),
      .pair_on        (pair_on),
      .pair_want      (pair_want),
      .pair_force     (pair_force),
      .pair_ready     (1'b1),
      .mrr_valid      (mrr_valid),
      .mrr_mreq       (mrr_mreq),
      .mrr_data       (mrr_data),
      .mrr_err        (mrr_err),
      .ref_prep_req   (ref_prep_req),
      .ref_prep_win   (ref_prep_win),
      .ref_prep_open  (ref_prep_open),
      .ref_prep_done  (ref_prep_done),
      .st_temp_code   (st_temp_code),
      .ev_temp_high   (ev_temp_high),
      .st_ref_unmet   (st_ref_unmet),
      .ev_ref_unmet   (ev_ref_unmet),
      .st_prog_unmet  (st_prog_unmet),
      .ev_prog_unmet  (ev_prog_unmet)
  );

  // ==========================================================================
  // Test controls
  // ==========================================================================

  // Traffic kinds
  localparam int TRAFFIC_MIXED = 0;
  localparam int TRAFFIC_BUSY = 1;
  localparam int TRAFFIC_STATIC = 2;

  int traffic_kind;
  int grant_force_pct;
  int grant_free_pct;
  int traffic_pct;
  int refab_gap;
  int refpb_gap;
  bit prep_enable;
  bit check_pref;

  // Configuration copies used by the model
  longint postpone;
  longint pullin;
  int idle_limit;
  bit per_bank;
  bit mr4_enable;
  int mr4_period;
  int temp_code_limit;

  function automatic void fail(string msg);
    $display("FAIL cycle %0d: %s", cyc, msg);
    $display("STATE mode %0d POSTPONE %0d PULLIN %0d model debt %0d now %f next due %f interval %f",
             per_bank, postpone, pullin, debt_now(), now_tick, next_due, ival_run);
    $display("STATE request %0d op %0d bank %0d force %0d open %h prep %0d done %0d", mreq_valid,
             mreq_op, mreq_bank, mreq_force, bank_tbl, ref_prep_req, ref_prep_done);
    $fatal(1, "%s", msg);
  endfunction

  // ==========================================================================
  // Reference model of the refresh rules
  // ==========================================================================
  // Time is kept in ticks as a real number, so a change of TICK (a slower or
  // faster clock) changes the time that one cycle lasts.

  bit    model_on;
  real   now_tick;
  real   next_due;
  real   ival_run;
  real   ival_eff;
  longint due_count;
  longint ref_count;
  real   bank_units [16];
  bit    round_done [8];
  real   over_since;
  bit    over_active;
  int    model_code;
  bit    model_code_valid;
  longint last_idle_ok_cyc;
  int    idle_run;

  // Coverage counters
  int    n_forced;
  int    n_pullin;
  int    n_free;
  int    n_pre;
  int    n_mrr;
  int    n_mrr_err;
  int    n_temp_high;
  int    n_prep;
  int    n_prep_paid;
  int    n_refpb;
  int    n_refab;
  int    n_tick_change;
  int    n_pref_checked;
  int    phase_mrr;

  function automatic int rate_of(int code);
    int e;
    e = int'(cfg_ref_rate[4*code+:4]);
    return (e == 0) ? 1 : e;
  endfunction

  function automatic int model_mult();
    if (!mr4_enable || !model_code_valid) return 4;
    return rate_of(model_code);
  endfunction

  function automatic int interval_of(int mult);
    int refi;
    int len;
    refi = per_bank ? int'(tset_refipb) : int'(tset_refiab);
    len  = (refi * mult) / 4;
    return (len == 0) ? 1 : len;
  endfunction

  function automatic int banks_per_interval();
    return per_bank ? 8 : 1;
  endfunction

  // The engine's tick runs from reset, and a change of TICK can cut one tick
  // short, so its due refreshes may run up to two ticks ahead of or behind
  // the model. Debt is counted with the next due if it falls within that
  // distance.
  localparam real PHASE_TOL = 2.0;
  real last_due;
  function automatic longint debt_lenient();
    return due_count + ((next_due - now_tick <= PHASE_TOL) ? 1 : 0) - ref_count;
  endfunction

  function automatic longint debt_now();
    return due_count - ref_count;
  endfunction

  task automatic model_start();
    model_on = 1'b1;
    now_tick = 0.0;
    ival_run = interval_of(model_mult());
    ival_eff = ival_run;
    next_due = ival_run;
    last_due = 0.0;
    due_count = 0;
    ref_count = 0;
    over_active = 1'b0;
    for (int b = 0; b < 16; b++) bank_units[b] = 0.0;
    for (int p = 0; p < 8; p++) round_done[p] = 1'b0;
    mrr_q.delete();
  endtask

  // One cycle of model time and the deadline checks
  task automatic model_step();
    real dt;
    real limit;
    int  len_new;
    if (!model_on) return;
    dt = 1.0 / ((tset_tick == 0) ? 1.0 : real'(tset_tick));
    now_tick += dt;
    for (int b = 0; b < 16; b++) bank_units[b] += dt / ival_eff;

    while (now_tick >= next_due) begin
      due_count++;
      last_due = next_due;
      len_new  = interval_of(model_mult());
      ival_run = len_new;
      ival_eff = len_new;
      next_due += len_new;
    end

    // Debt limit with one tick of tolerance
    if (debt_now() > postpone) begin
      if (!over_active) begin
        over_active = 1'b1;
        over_since  = now_tick;
      end else if (now_tick - over_since > PHASE_TOL) begin
        fail($sformatf(
             "debt %0d above POSTPONE %0d for %f ticks", debt_now(), postpone, now_tick - over_since
             ));
      end
    end else begin
      over_active = 1'b0;
    end

    // Bank deadline in refresh intervals with one tick of tolerance
    limit = (postpone + 1) * banks_per_interval() + PHASE_TOL / ival_eff;
    for (int b = 0; b < 16; b++) begin
      if (bank_units[b] > limit)
        fail($sformatf(
             "bank %0d unrefreshed for %f intervals, limit %0d",
             b,
             bank_units[b],
             (postpone + 1) * banks_per_interval()
             ));
    end
  endtask

  // A new code changes the interval in which it arrives to the longer one
  task automatic model_code_update(int code);
    int old_mult;
    int len_new;
    old_mult = model_mult();
    model_code = code;
    model_code_valid = 1'b1;
    if (model_mult() != old_mult) begin
      len_new = interval_of(model_mult());
      if (len_new > ival_eff) ival_eff = len_new;
    end
  endtask

  task automatic model_refresh(bit all, int pair, bit forced);
    longint debt_after;
    bit any_quiet;
    ref_count++;
    debt_after = debt_lenient();
    if (all) begin
      for (int b = 0; b < 16; b++) bank_units[b] = 0.0;
      n_refab++;
    end else begin
      if (round_done[pair]) fail($sformatf("pair %0d refreshed twice in one round", pair));
      if (check_pref && !forced) begin
        any_quiet = 1'b0;
        for (int q = 0; q < 8; q++) begin
          if (!round_done[q] && !txq_bank_work[q] && !txq_bank_work[q+8]) any_quiet = 1'b1;
        end
        if ((txq_bank_work[pair] || txq_bank_work[pair+8]) && any_quiet)
          fail($sformatf("busy pair %0d chosen while a quiet pair was owed", pair));
        n_pref_checked++;
      end
      round_done[pair]   = 1'b1;
      bank_units[pair]   = 0.0;
      bank_units[pair+8] = 0.0;
      if (round_done.and() == 1'b1) begin
        for (int q = 0; q < 8; q++) round_done[q] = 1'b0;
      end
      n_refpb++;
    end

    if (forced) begin
      n_forced++;
    end else begin
      // An unforced refresh never takes the debt below -PULLIN, and one that
      // runs ahead of the due refreshes needs an idle channel.
      if (debt_after < -pullin)
        fail($sformatf("pull-in took debt to %0d, limit -%0d", debt_after, pullin));
      if (debt_after < 0) begin
        if (cyc - last_idle_ok_cyc > 6)
          fail($sformatf("refresh ahead of time without %0d idle cycles", idle_limit));
        n_pullin++;
      end else begin
        n_free++;
      end
    end
  endtask

  // ==========================================================================
  // Directed cases and their exact due model
  // ==========================================================================
  // The model follows section 12 tick by tick, so that a due, a grant, an MR4
  // result, a window or SRE/SRX can be placed in one chosen cycle. A code
  // sets the length of an interval that starts two or more cycles after its
  // result.

  bit     directed;
  bit     grant_unforced;
  int     dir_code;
  longint dir_mrr_at;
  bit     dir_sync;
  bit     dir_slot_now;
  logic [4:0] dir_slot_op;
  bit     dm_sr;
  int     dm_count;
  int     dm_len;
  longint dm_debt;
  longint dm_debt_max;
  longint dm_debt_min;
  int     dm_next_len;
  int     dm_code;
  bit     dm_code_valid;
  longint dm_force_at;
  longint dm_last_grant;
  int     n_dir_force;
  int     n_dir_meet;
  int     n_dir_revoke;
  int     n_dir_short;
  bit     dm_long_window;
  int     n_dir_long;
  longint dm_long_debt;

  function automatic int dm_interval();
    int e;
    int refi;
    int len;
    e = (!mr4_enable || !dm_code_valid) ? 4 : rate_of(dm_code);
    refi = per_bank ? int'(tset_refipb) : int'(tset_refiab);
    len = (refi * e) / 4;
    return (len == 0) ? 1 : len;
  endfunction

  function automatic longint dm_limit();
    return (postpone == 0) ? 1 : postpone;
  endfunction

  // The next rising edge ends an interval
  function automatic bit dm_due_next();
    return directed && cfg_ctrl[CTRL_REF_EN] && init_done && !dm_sr && ref_tick && (dm_count + 1 >= dm_len);
  endfunction

  always @(posedge clk) begin
    bit run;
    bit due;
    bit grant_ref;
    if (trace && directed && (ref_tick || mrr_valid || mreq_grant))
      $display("TRACE %0d dm debt %0d count %0d len %0d next %0d code %0d | dut debt %0d cnt %0d len %0d due %0d tick %0d mrr %0d grant %0d",
               cyc, dm_debt, dm_count, dm_len, dm_next_len, dm_code, $signed(u_dut.ref_debt_q), u_dut.ref_ival_cnt_q,
               u_dut.ref_ival_len_q, u_dut.ref_due_q, ref_tick, mrr_valid, mreq_grant);
    run = cfg_ctrl[CTRL_REF_EN] && init_done && !dm_sr;
    grant_ref = mreq_grant && (mreq_op inside {MDC_OP_REFAB, MDC_OP_REFPB});
    if (!directed || !rst_n) begin
      dm_debt = 0;
    end else begin
      if (!run) begin
        dm_count = 0;
        dm_len   = dm_interval();
        dm_debt  = 0;
      end else begin
        due = ref_tick && (dm_count + 1 >= dm_len);
        if (due) begin
          dm_count = 0;
          dm_len = dm_next_len;
        end else if (ref_tick) begin
          dm_count++;
        end
        if (due && !grant_ref) dm_debt++;
        if (grant_ref && !due) dm_debt--;
        // An MR4 read granted in the cycle of the due starts the settle time
        // as well
        if (mreq_grant && !grant_ref) dm_last_grant = cyc;
        if (due && !grant_ref && dm_debt == dm_limit())
          dm_force_at = (dm_last_grant + 7 > cyc + 3) ? dm_last_grant + 7 : cyc + 3;
        // A command of the engine granted meanwhile holds the request for
        // the settle time
        else if (mreq_grant && dm_force_at > cyc) dm_force_at = cyc + 7;
        // Inside a window the request waits for its end (section 12.4), and
        // a refresh granted meanwhile pays the debt
        if (ref_prep_req || grant_ref) dm_force_at = 0;
        if (mreq_grant) dm_last_grant = cyc;
      end
      dm_next_len = dm_interval();
      if (dm_debt > dm_debt_max) dm_debt_max = dm_debt;
      if (dm_debt < dm_debt_min) dm_debt_min = dm_debt;

      // SRE stops the engine and SRX restarts it
      if (slot_valid && slot_op == MDC_OP_SRE) begin
        dm_sr = 1'b1;
        dm_force_at = 0;
      end
      if (slot_valid && slot_op == MDC_OP_SRX) dm_sr = 1'b0;

      // MR4 reads and results
      if (mrr_valid && mrr_mreq == 2'(MDC_MREQ_REFRESH) && !mrr_err) begin
        dm_code = int'(mrr_data[2:0]);
        dm_code_valid = 1'b1;
      end
    end
  end

  // Limits and the deadline cycle of a forced refresh
  always @(negedge clk) begin
    if (directed && rst_n) begin
      if (dm_long_window && !ref_prep_req && dm_debt < dm_limit()) dm_long_window = 1'b0;
      if (dm_debt > dm_limit() && !dm_long_window)
        fail($sformatf("debt %0d past the postponement limit %0d", dm_debt, dm_limit()));
      if (!per_bank && dm_debt < -pullin)
        fail($sformatf("debt %0d past the pull-in limit -%0d", dm_debt, pullin));
      if (dm_force_at >= cyc && mreq_valid && mreq_force) begin
        dm_force_at = 0;
        n_dir_force++;
      end else if (cyc == dm_force_at) begin
          fail($sformatf("refresh at the postponement limit not requested three cycles after its due tick (model debt %0d, code %0d, length %0d)",
                         dm_debt, dm_code, dm_len));
      end
    end
  end

  // ==========================================================================
  // Scheduler, bank table and traffic
  // ==========================================================================

  logic [15:0] bank_tbl;
  logic        slot_prev_valid;
  logic [ 4:0] slot_prev_op;
  logic [ 3:0] slot_prev_bank;
  logic        slot_prev_ap;
  int          ref_gap_cnt;
  int          static_work_cnt;

  function automatic logic [15:0] apply_cmd(logic [15:0] open, logic v, logic [4:0] op,
                                            logic [3:0] bank, logic ap);
    logic [15:0] r;
    r = open;
    if (v) begin
      case (op)
        MDC_OP_ACT: r[bank] = 1'b1;
        MDC_OP_PRE: r[bank] = 1'b0;
        MDC_OP_PREA, MDC_OP_REFAB, MDC_OP_SRE: r = 16'd0;
        MDC_OP_REFPB: begin
          r[{1'b0, bank[2:0]}] = 1'b0;
          r[{1'b1, bank[2:0]}] = 1'b0;
        end
        MDC_OP_RD, MDC_OP_WR, MDC_OP_MWR: if (ap) r[bank] = 1'b0;
        default: ;
      endcase
    end
    return r;
  endfunction

  // MR4 responses in flight
  typedef struct {
    longint at;
    bit     err;
    int     code;
    bit     other;
  } mrr_resp_t;
  mrr_resp_t mrr_q           [$];
  longint    temp_expect_cyc;
  bit        temp_expect;

  task automatic sched_cycle();
    logic [15:0] view;
    logic [15:0] masked;
    bit          legal;
    bit          grant;
    int          b;
    int          pct;

    view = apply_cmd(bank_tbl, slot_valid, slot_op, slot_bank, slot_ap);

    pick_valid = 1'b0;
    pick_op    = MDC_OP_NOP;
    pick_bank  = 4'd0;
    pick_ap    = 1'b0;
    mreq_grant = 1'b0;
    if (ref_gap_cnt > 0) ref_gap_cnt--;

    // Legality of the request as the scheduler sees it. A request is built
    // before the slot command is seen, so it may find its bank changed by
    // that command, and is then not granted.
    legal = 1'b0;
    if (mreq_valid) begin
      case (mreq_op)
        MDC_OP_NOP: begin
          if (!mreq_force) fail("unforced hold request");
          legal = 1'b0;
        end
        MDC_OP_PRE: begin
          if (!bank_tbl[mreq_bank]) fail($sformatf("PRE requested to closed bank %0d", mreq_bank));
          legal = view[mreq_bank] && (mreq_force || !txq_bank_work[mreq_bank]);
        end
        MDC_OP_PREA: legal = mreq_force || (txq_bank_work == 16'd0);
        MDC_OP_REFAB: begin
          if (bank_tbl != 16'd0) fail($sformatf("REFAB requested with banks %h open", bank_tbl));
          legal = (view == 16'd0) && (ref_gap_cnt == 0);
        end
        MDC_OP_REFPB: begin
          if (mreq_bank[3]) fail($sformatf("REFPB bank field %0d", mreq_bank));
          if (bank_tbl[{1'b0, mreq_bank[2:0]}] || bank_tbl[{1'b1, mreq_bank[2:0]}])
            fail($sformatf("REFPB requested to open pair %0d", mreq_bank[2:0]));
          legal = !view[{1'b0, mreq_bank[2:0]}] && !view[{1'b1, mreq_bank[2:0]}] &&
              (ref_gap_cnt == 0);
        end
        MDC_OP_MRR: legal = 1'b1;
        default: fail($sformatf("unexpected request opcode %0d", mreq_op));
      endcase
    end

    pct   = mreq_force ? grant_force_pct : grant_free_pct;
    grant = mreq_valid && legal && ($urandom_range(99) < pct);
    if (directed) grant = mreq_valid && legal && (mreq_force || (mreq_op == MDC_OP_MRR) || grant_unforced);

    if (grant) begin
      if (trace)
        $display(
            "TRACE %0d grant op %0d bank %0d force %0d model debt %0d",
            cyc,
            mreq_op,
            mreq_bank,
            mreq_force,
            debt_now()
        );
      mreq_grant = 1'b1;
      pick_valid = 1'b1;
      pick_op    = mreq_op;
      pick_bank  = mreq_bank;
      case (mreq_op)
        MDC_OP_REFAB: begin
          ref_gap_cnt = refab_gap;
          if (!directed) model_refresh(1'b1, 0, mreq_force);
        end
        MDC_OP_REFPB: begin
          ref_gap_cnt = refpb_gap;
          if (!directed) model_refresh(1'b0, int'(mreq_bank[2:0]), mreq_force);
        end
        MDC_OP_MRR: begin
          mrr_resp_t r;
          n_mrr++;
          phase_mrr++;
          r.at = cyc + longint'($urandom_range(40, 5));
          r.err = ($urandom_range(99) < 20);
          r.code = $urandom_range(7);
          if (directed) begin
            r.at = (dir_mrr_at > cyc) ? dir_mrr_at : cyc + 6;
            r.err = 1'b0;
            r.code = dir_code;
          end
          r.other = 1'b0;
          mrr_q.push_back(r);
        end
        default: n_pre++;
      endcase
    end else if (!directed && !chan_idle && $urandom_range(99) < traffic_pct) begin
      // Traffic command, never an ACT or column command to a forced bank
      masked = (mreq_valid && mreq_force) ? mreq_banks : 16'd0;
      b = $urandom_range(15);
      if (!view[b] && !masked[b] && (traffic_kind != TRAFFIC_STATIC || txq_bank_work[b])) begin
        pick_valid = 1'b1;
        pick_op    = MDC_OP_ACT;
        pick_bank  = b[3:0];
      end else if (view[b] && ($urandom_range(
              99
          ) < ((traffic_kind == TRAFFIC_BUSY) ? 10 : 40))) begin
        pick_valid = 1'b1;
        pick_bank  = b[3:0];
        if (!masked[b] && ($urandom_range(1) == 1)) begin
          pick_op = MDC_OP_RD;
          pick_ap = 1'b1;
        end else begin
          pick_op = MDC_OP_PRE;
        end
      end
    end
  endtask

  // Slot register and bank table, loaded at the clock edge as the scheduler
  // loads them, so that the engine sees its own command in the slot before
  // the next pick is made
  always @(posedge clk) begin
    if (rst_n) begin
      bank_tbl = apply_cmd(bank_tbl, slot_valid, slot_op, slot_bank, slot_ap);
      sched_bank_open <= bank_tbl;
      slot_valid <= pick_valid || dir_slot_now;
      slot_op    <= dir_slot_now ? dir_slot_op : pick_op;
      slot_bank  <= dir_slot_now ? 4'd0 : pick_bank;
      slot_ap    <= !dir_slot_now && pick_ap;
      slot_maint <= !dir_slot_now && pick_valid && mreq_grant;
      slot_mreq  <= (!dir_slot_now && pick_valid && mreq_grant) ? 2'(MDC_MREQ_REFRESH) :
          2'(MDC_MREQ_CALIB);
      dir_slot_now = 1'b0;
    end
  end

  // Traffic state: idle flag and queued work
  task automatic traffic_state();
    if (directed) return;
    case (traffic_kind)
      TRAFFIC_BUSY: begin
        chan_idle = 1'b0;
        txq_bank_work = 16'hFFFF;
      end
      TRAFFIC_STATIC: begin
        chan_idle = 1'b0;
      end
      default: begin
        if ($urandom_range(999) < 8) chan_idle = !chan_idle;
        if (chan_idle) txq_bank_work = 16'd0;
        else if ($urandom_range(99) < 3) txq_bank_work = 16'($urandom);
      end
    endcase
    if (chan_idle) idle_run++;
    else idle_run = 0;
    if (chan_idle && idle_run > idle_limit) last_idle_ok_cyc = cyc;
  endtask

  // MR4 results, including results discarded by out-of-step recovery and
  // results of other requesters
  task automatic mrr_cycle();
    mrr_valid = 1'b0;
    mrr_mreq  = 2'd0;
    mrr_data  = 8'd0;
    mrr_err   = 1'b0;
    if (temp_expect && cyc == temp_expect_cyc) begin
      if (!ev_temp_high) fail("ev_temp_high missing after a hot MR4 code");
      temp_expect = 1'b0;
      n_temp_high++;
    end else if (ev_temp_high) begin
      fail("ev_temp_high without a valid hot MR4 code");
    end
    // A new code is delivered away from the due refreshes, so that the model
    // and the engine agree on the interval that it starts.
    if (mrr_q.size() > 0 && mrr_q[0].at <= cyc && (model_on || directed) && (directed ? (!dir_sync || dm_due_next()) :
        ((now_tick - last_due > PHASE_TOL + 0.5) && (next_due - now_tick > PHASE_TOL + 0.5)))) begin
      mrr_resp_t r;
      r = mrr_q.pop_front();
      mrr_valid = 1'b1;
      mrr_data = {5'($urandom), 3'(r.code)};
      mrr_err = r.err;
      if (r.err) begin
        n_mrr_err++;
      end else begin
        model_code_update(r.code);
        if (trace) $display("TRACE %0d code %0d multiplier %0d", cyc, r.code, model_mult());
        if (r.code >= temp_code_limit) begin
          temp_expect = 1'b1;
          temp_expect_cyc = cyc + 1;
        end
      end
    end else if (!directed && $urandom_range(999) < 3) begin
      // A result for the calibration manager must be ignored
      mrr_valid = 1'b1;
      mrr_mreq  = 2'(MDC_MREQ_CALIB);
      mrr_data  = 8'($urandom);
    end
  endtask

  // Temperature status follows the last valid code
  always @(posedge clk) begin
    if (rst_n && model_code_valid && !mrr_valid && st_temp_code != 3'(model_code))
      fail($sformatf("TEMP code %0d, expected %0d", st_temp_code, model_code));
  end

  // ==========================================================================
  // Programming check
  // ==========================================================================
  // Condition of the refresh section, from the programmed values. The status
  // may trail a change by 32 cycles, and the event marks each rise.

  localparam int UNMET_SETTLE = 32;

  int n_unmet_rise;
  int n_unmet_low;
  int n_unmet_high;
  int unmet_stable;
  logic [511:0] unmet_inputs_prev;

  // Shortest interval in cycles at the smallest multiplier the engine can use
  function automatic longint short_interval();
    int tick;
    int mult;
    int ticks;
    int e;
    tick = (tset_tick == 0) ? 1 : int'(tset_tick);
    mult = 4;
    if (cfg_ref1[REF_MR4_EN]) begin
      for (int c = 0; c < 8; c++) begin
        e = int'(cfg_ref_rate[4*c+:4]);
        if (e == 0) e = 1;
        if (e < mult) mult = e;
      end
    end
    ticks = ((cfg_ctrl[CTRL_REF_PB] ? int'(tset_refipb) : int'(tset_refiab)) * mult) / 4;
    if (ticks == 0) ticks = 1;
    return longint'(ticks) * longint'(tick);
  endfunction

  // Terms of the deadline rows
  function automatic int row_m();
    int m;
    m = int'(tset_tras);
    if (int'(tset_trtp) > m) m = int'(tset_trtp);
    if (int'(tset_twtp) > m) m = int'(tset_twtp);
    if (int'(tset_trdaact) > m) m = int'(tset_trdaact);
    if (int'(tset_twraact) > m) m = int'(tset_twraact);
    if (int'(tset_tzqlat) > m) m = int'(tset_tzqlat);
    if (int'(tset_tmrd) > m) m = int'(tset_tmrd);
    return m;
  endfunction

  function automatic int row_z();
    if (!cfg_ctrl[CTRL_REF_PB] || !cfg_ctrl[CTRL_REFPB_FAW]) return 0;
    return (tset_tfaw > tset_trrd) ? int'(tset_tfaw) : int'(tset_trrd);
  endfunction

  // Cab in all-bank mode, Cpb in per-bank mode
  function automatic int row_close();
    int rp;
    rp = (tset_trpab > tset_trppb) ? int'(tset_trpab) : int'(tset_trppb);
    if (cfg_ctrl[CTRL_REF_PB]) return row_m() + 3 * int'(tset_tppd) + rp + row_z();
    return row_m() + int'(tset_tppd) + rp;
  endfunction

  // Hab in all-bank mode, Hpb in per-bank mode
  function automatic int row_hold();
    int pd;
    pd = int'(tset_tcke) + int'(tset_txp);
    return (row_close() > pd) ? row_close() : pd;
  endfunction

  function automatic bit deadline_rows_met();
    longint len;
    int tick;
    int h;
    int first;
    len  = short_interval();
    tick = (tset_tick == 0) ? 1 : int'(tset_tick);
    h    = row_hold();
    if (cfg_ctrl[CTRL_REF_PB]) begin
      first = (int'(tset_tpbr2pbr) > h) ? int'(tset_tpbr2pbr) : h;
      return (len >= longint'(first + 24)) && (2 * len >= longint'(int'(tset_txsr) + tick + 24)) &&
          (8 * len >= longint'(tset_trfcpb));
    end
    first = (int'(tset_trfcab) > h) ? int'(tset_trfcab) : h;
    return (len >= longint'(first + h + 32)) && (2 * len >= longint'(int'(tset_txsr) + tick + h + 32));
  endfunction

  // Rows before the waits of a refresh at its deadline were counted, kept to
  // show programming that they took as inside
  function automatic bit former_rows_met();
    longint len;
    int last;
    int close;
    int need;
    len = short_interval();
    if (!cfg_ctrl[CTRL_REF_PB]) return len >= longint'(int'(tset_trfcab) + int'(tset_trpab) + 8);
    last = int'(tset_tras);
    if (int'(tset_trtp) > last) last = int'(tset_trtp);
    if (int'(tset_twtp) > last) last = int'(tset_twtp);
    close = last + int'(tset_trppb);
    if (int'(tset_trdaact) > close) close = int'(tset_trdaact);
    if (int'(tset_twraact) > close) close = int'(tset_twraact);
    need = ((tset_tpbr2pbr > tset_trppb) ? int'(tset_tpbr2pbr) : int'(tset_trppb));
    if (close > need) need = close;
    return (len >= longint'(need + 8)) && (8 * len >= longint'(tset_trfcpb));
  endfunction

  // Window rows: each requested length (the field plus one) within the debt
  // span, and within the age deadline less one interval per pair and one
  // for the due at which the window opens in per-bank mode
  function automatic bit window_over(int field);
    int wanted;
    int pp;
    wanted = field + 1;
    pp = int'(cfg_ref0[REF_POSTPONE_LSB+:4]);
    if (wanted > pp + int'(cfg_ref0[REF_PULLIN_LSB+:4])) return 1'b1;
    if (cfg_ctrl[CTRL_REF_PB]) return wanted + 9 > 8 * (pp + 1);
    return wanted > pp;
  endfunction

  function automatic bit unmet_expected();
    return cfg_ctrl[CTRL_REF_EN] && (!deadline_rows_met() ||
        window_over(int'(cfg_maint_win[WIN_SWITCH_LSB+:8])) ||
        window_over(int'(cfg_maint_win[WIN_TRAIN_LSB+:8])) ||
        window_over(int'(cfg_maint_win[WIN_UPD_LSB+:8])));
  endfunction

  always @(posedge clk) begin
    logic [511:0] now_inputs;
    now_inputs = 512'({cfg_ctrl, cfg_ref0, cfg_ref1, cfg_ref_rate, cfg_maint_win, tset_tick, tset_refiab,
                  tset_refipb, tset_trfcab, tset_trfcpb, tset_trpab, tset_trppb, tset_tpbr2pbr, tset_tras,
                  tset_trtp, tset_twtp, tset_trdaact, tset_twraact, tset_tppd, tset_tmrd, tset_tzqlat,
                  tset_tcke, tset_txp, tset_txsr, tset_tfaw, tset_trrd});
    if (!rst_n || now_inputs != unmet_inputs_prev) unmet_stable = 0;
    else if (unmet_stable < UNMET_SETTLE) unmet_stable++;
    unmet_inputs_prev = now_inputs;
    if (rst_n) begin
      if (ev_ref_unmet !== (st_ref_unmet && !$past(st_ref_unmet)))
        fail($sformatf("REF_UNMET event %0d with status %0d after %0d", ev_ref_unmet, st_ref_unmet,
                       $past(st_ref_unmet)));
      if (ev_ref_unmet) n_unmet_rise++;
      if (unmet_stable == UNMET_SETTLE) begin
        if (st_ref_unmet !== unmet_expected())
          fail($sformatf("REF_UNMET %0d, expected %0d", st_ref_unmet, unmet_expected()));
        if (st_ref_unmet) n_unmet_high++;
        else if (cfg_ctrl[CTRL_REF_EN]) n_unmet_low++;
      end
    end
  end

  // Edges of the deadline rows. Each case puts one term of the rows of the
  // current mode exactly on its row, or one cycle past it, with every other
  // term well inside. Lead 0 is tRFCab or tpbR2pbR, leads 1 to 7 the terms
  // of M (tRAS, tRTP, tWTP, tRDA_ACT, tWRA_ACT, tZQLAT, tMRD), 8 tCKE + tXP,
  // 9 the tXSR row, and in per-bank mode 10 tRFCpb and 11 the four-activate
  // term Z. A term that doubles in the all-bank row is put on the largest
  // value inside it, and one above.
  localparam int ROW_LEADS = 12;
  int n_row_edge[2][2];
  int n_row_lead[2][ROW_LEADS];
  int n_row_former;

  task automatic set_m_term(int lead, int value);
    case (lead)
      1: tset_tras = 8'(value);
      2: tset_trtp = 8'(value);
      3: tset_twtp = 8'(value);
      4: tset_trdaact = 8'(value);
      5: tset_twraact = 8'(value);
      6: tset_tzqlat = 8'(value);
      default: tset_tmrd = 8'(value);
    endcase
  endtask

  task automatic row_small();
    for (int k = 1; k <= 7; k++) set_m_term(k, $urandom_range(6, 2));
    tset_tppd     = 8'($urandom_range(2));
    tset_trpab    = 8'($urandom_range(6, 2));
    tset_trppb    = 8'($urandom_range(6, 2));
    tset_tcke     = 8'($urandom_range(4, 2));
    tset_txp      = 8'($urandom_range(4, 2));
    tset_txsr     = 12'($urandom_range(20, 2));
    tset_trfcab   = 12'($urandom_range(20, 2));
    tset_tpbr2pbr = 8'($urandom_range(20, 2));
    tset_trfcpb   = 12'($urandom_range(40, 2));
    tset_tfaw     = 8'($urandom_range(8));
    tset_trrd     = 8'($urandom_range(4));
    cfg_ctrl[CTRL_REFPB_FAW] = 1'($urandom_range(1));
    cfg_maint_win = 32'h0001_0101;
  endtask

  task automatic row_case(int lead, bit outside);
    bit pb;
    int len;
    int tick;
    int hold;
    int target;
    int rest;
    @(negedge clk);
    pb   = cfg_ctrl[CTRL_REF_PB];
    len  = int'(short_interval());
    tick = (tset_tick == 0) ? 1 : int'(tset_tick);
    row_small();
    hold = row_hold();
    target = pb ? len - 24 + int'(outside) : (len - 32) / 2 + int'(outside);
    case (lead)
      0: begin
        if (pb) tset_tpbr2pbr = 8'(len - 24 + int'(outside));
        else tset_trfcab = 12'(len - 32 - hold + int'(outside));
      end
      8: begin
        tset_tcke = 8'(target / 2);
        tset_txp  = 8'(target - target / 2);
      end
      9: begin
        if (pb) tset_txsr = 12'(2 * len - tick - 24 + int'(outside));
        else tset_txsr = 12'(2 * len - tick - hold - 32 + int'(outside));
      end
      10: tset_trfcpb = 12'(8 * len + int'(outside));
      11: begin
        cfg_ctrl[CTRL_REFPB_FAW] = 1'b1;
        tset_tfaw = 8'd0;
        tset_trrd = 8'($urandom_range(4));
        rest = row_close() - row_z();
        tset_tfaw = 8'(target - rest);
      end
      default: begin
        set_m_term(lead, 0);
        rest = row_close() - row_m();
        set_m_term(lead, target - rest);
      end
    endcase
    if (deadline_rows_met() != !outside)
      fail($sformatf("row case %0d in mode %0d drawn %s the rows at interval %0d", lead, pb,
                     deadline_rows_met() ? "inside" : "outside", len));
    if (unmet_expected() != outside)
      fail($sformatf("condition model gives %0d for row case %0d at interval %0d", unmet_expected(), lead, len));
    if (outside && former_rows_met()) n_row_former++;
    wait_cycles(UNMET_SETTLE + 8);
    if (st_ref_unmet !== outside)
      fail($sformatf("REF_UNMET %0d in row case %0d of mode %0d, %s the rows at interval %0d (hold %0d)",
                     st_ref_unmet, lead, pb, outside ? "outside" : "inside", len, row_hold()));
    n_row_edge[pb][outside]++;
    n_row_lead[pb][lead]++;
  endtask

  // Programming of a deadline miss under the former all-bank row: a
  // 60-cycle interval against tRFCab 20 and a close-out led by tRAS 50, with
  // the other waits at the values of the top set point
  int n_row_defect;

  task automatic defect_case();
    @(negedge clk);
    tset_trfcab   = 12'd20;
    tset_tras     = 8'd50;
    tset_trc      = 8'd64;
    tset_trcd     = 8'd11;
    tset_trppb    = 8'd11;
    tset_trpab    = 8'd13;
    tset_trrd     = 8'd3;
    tset_tfaw     = 8'd12;
    tset_trtp     = 8'd5;
    tset_twtp     = 8'd28;
    tset_trdaact  = 8'd16;
    tset_twraact  = 8'd39;
    tset_tppd     = 8'd2;
    tset_tmrd     = 8'd9;
    tset_tzqlat   = 8'd18;
    tset_tcke     = 8'd5;
    tset_txp      = 8'd5;
    tset_txsr     = 12'd173;
    cfg_maint_win = 32'h0001_0101;
    if (short_interval() != 60) fail($sformatf("defect case at interval %0d", short_interval()));
    if (!former_rows_met() || deadline_rows_met())
      fail("defect case not inside the former row and outside the new rows");
    wait_cycles(UNMET_SETTLE + 8);
    $display("RESULT defect case: interval %0d, former row %0d, Hab %0d, rows %0d and %0d, REF_UNMET %0d",
             short_interval(), int'(tset_trfcab) + int'(tset_trpab) + 8, row_hold(),
             (int'(tset_trfcab) > row_hold() ? int'(tset_trfcab) : row_hold()) + row_hold() + 32,
             (int'(tset_txsr) + int'(tset_tick) + row_hold() + 33) / 2, st_ref_unmet);
    if (st_ref_unmet !== 1'b1) fail("REF_UNMET 0 for the defect case, outside the all-bank rows");
    n_row_defect++;
  endtask

  // Progress row at the top set point, where a WR with auto-precharge to one
  // bank holds the PREA of a forced REFAB for tWRA_ACT while another bank is
  // open. The row for reads and writes is 389 cycles with C = 2 * Cab + 8
  // (Cab 54). The interval of 314 cycles meets the row built on the former
  // close-out max(max(tRAS, tRTP, tWTP) + tRPab, tRDA_ACT, tWRA_ACT) of 41.
  int n_prog_defect;

  task automatic prog_defect_step(int len, bit unmet);
    @(negedge clk);
    tset_refiab = 12'(len);
    if (short_interval() != longint'(len)) fail($sformatf("progress case at interval %0d", short_interval()));
    wait_cycles(UNMET_SETTLE + 8);
    $display("RESULT progress case: interval %0d, row %0d, PROG_UNMET %0d, REF_UNMET %0d", len,
             prog_ab_row(prog_terms()), st_prog_unmet, st_ref_unmet);
    if (st_prog_unmet !== unmet)
      fail($sformatf("PROG_UNMET %0d at interval %0d of the progress case, %0d expected", st_prog_unmet, len, unmet));
    if (st_ref_unmet !== 1'b0) fail("REF_UNMET 1 in the progress case, inside the deadline rows");
  endtask

  task automatic prog_defect_case();
    @(negedge clk);
    tset_trfcab   = 12'd168;
    tset_trfcpb   = 12'd84;
    tset_tras     = 8'd26;
    tset_trc      = 8'd37;
    tset_trcd     = 8'd11;
    tset_trppb    = 8'd11;
    tset_trpab    = 8'd13;
    tset_trrd     = 8'd3;
    tset_tfaw     = 8'd12;
    tset_tccdl    = 8'd4;
    tset_twtrl    = 8'd13;
    tset_trtw     = 8'd9;
    tset_trtp     = 8'd5;
    tset_twtp     = 8'd28;
    tset_trdaact  = 8'd16;
    tset_twraact  = 8'd39;
    tset_tppd     = 8'd2;
    tset_tmrd     = 8'd9;
    tset_tzqlat   = 8'd18;
    tset_tcke     = 8'd5;
    tset_txp      = 8'd5;
    tset_txsr     = 12'd173;
    tset_tpbr2pbr = 8'd54;
    tset_tpbr2act = 8'd5;
    tset_rwin     = 4'd3;
    tset_caact    = 2'd2;
    tset_cacol    = 2'd1;
    tset_capre    = 2'd1;
    tset_caref    = 2'd1;
    cfg_maint_win = 32'h0001_0101;
    cfg_txq[TXQ_STARVE_LSB+:TXQ_STARVE_W] = 16'd2048;
    cfg_sched0[SCHED_BATCH_MIN_LSB+:SCHED_CNT_W] = 6'd4;
    cfg_sched0[SCHED_BATCH_MAX_LSB+:SCHED_CNT_W] = 6'd8;
    if (prog_terms().c != 116 || prog_ab_row(prog_terms()) != 64'd389)
      fail($sformatf("progress case with C %0d and row %0d", prog_terms().c, prog_ab_row(prog_terms())));
    prog_defect_step(314, 1'b1);
    prog_defect_step(388, 1'b1);
    prog_defect_step(389, 1'b0);
    n_prog_defect++;
  endtask

  // A stop clears every age and the debt. The engine is stopped for one
  // cycle at an age force under POSTPONE 0 and restarted with POSTPONE 2,
  // where nothing can be forced until the first due, so no forced request
  // may follow the restart. The stop falls in a cycle without a request or a
  // command in the slot, so that no refresh step is cut.
  int n_restart;

  task automatic restart_at_age_force();
    int waited;
    waited = 0;
    @(negedge clk);
    while (!(u_dut.ref_age_force_q && !mreq_valid && !slot_valid) && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    if (waited == 20000) return;
    cfg_ctrl[CTRL_REF_EN] = 1'b0;
    @(negedge clk);
    postpone = 2;
    cfg_ref0[REF_POSTPONE_LSB+:4] = 4'd2;
    cfg_ctrl[CTRL_REF_EN] = 1'b1;
    repeat (8) begin
      @(negedge clk);
      if (mreq_valid && mreq_force) fail("forced refresh request right after a restart");
    end
    n_restart++;
    while (mreq_valid || slot_valid) @(negedge clk);
    cfg_ctrl[CTRL_REF_EN] = 1'b0;
    repeat (4) @(negedge clk);
    postpone = 0;
    cfg_ref0[REF_POSTPONE_LSB+:4] = 4'd0;
    cfg_ctrl[CTRL_REF_EN] = 1'b1;
  endtask

  // ==========================================================================
  // Progress condition
  // ==========================================================================
  // The rows of the progress condition, written from the specification with
  // its term names. STATUS.PROG_UNMET may trail a change by 32 cycles.

  int n_prog_rise;
  int n_prog_high;
  int n_prog_low;
  int n_prog_edge[2][2];
  int n_prog_hole[2];
  int prog_stable;
  logic [511:0] prog_inputs_prev;

  function automatic int imax(int a, int b);
    return (a > b) ? a : b;
  endfunction

  function automatic int ca_count(logic [1:0] field);
    return (field == 2'd0) ? 1 : int'(field);
  endfunction

  typedef struct {
    int x;
    int rcd;
    int c;
    int f;
    int r;
    int t;
    int d;
    int e;
    int k;
    bit sched;
  } prog_terms_t;

  function automatic prog_terms_t prog_terms();
    prog_terms_t p;
    int bmin;
    int bmax;
    bmin = int'(cfg_sched0[SCHED_BATCH_MIN_LSB+:SCHED_CNT_W]);
    bmax = int'(cfg_sched0[SCHED_BATCH_MAX_LSB+:SCHED_CNT_W]);
    p.x = imax(imax(int'(tset_tccdl), int'(tset_twtrl)), imax(imax(int'(tset_trtw), imax(int'(tset_rwin) + 1, 2)),
                                                             ca_count(tset_cacol)));
    p.rcd = imax(int'(tset_trcd), imax(ca_count(tset_caact), 2));
    // C = 2 * Cab + 8, with Cab the all-bank close-out of the deadline rows
    p.c = 2 * (row_m() + int'(tset_tppd) + imax(int'(tset_trpab), int'(tset_trppb))) + 8;
    p.f = imax(imax(imax(int'(tset_trfcab), int'(tset_tfaw)), int'(tset_trc)) + p.rcd, p.x);
    p.r = imax(int'(tset_tras) + int'(tset_trppb), imax(int'(tset_trrd), int'(tset_tfaw)));
    p.t = imax(int'(tset_tpbr2pbr), 1);
    p.d = imax(imax(int'(tset_tpbr2act), int'(tset_trrd)), int'(tset_tfaw));
    p.e = 2 * ca_count(tset_capre) + ca_count(tset_caref);
    p.k = imax(bmin, bmax);
    p.sched = (cfg_txq[TXQ_STARVE_LSB+:TXQ_STARVE_W] != 0) && (bmin != 0) && (bmax != 0);
    return p;
  endfunction

  // All-bank row for reads and writes, in cycles of L
  function automatic longint prog_ab_row(prog_terms_t p);
    return longint'(p.c + p.f + 2 * p.r + 20);
  endfunction

  // Per-bank row for reads and writes, as need against 7 * T
  function automatic int prog_pb_need(prog_terms_t p);
    return imax(int'(tset_trfcpb), int'(tset_trc)) + p.d + p.rcd + (p.k + 1) * p.x + 2 * p.e;
  endfunction

  function automatic bit prog_expected();
    prog_terms_t p;
    bit rows_met;
    p = prog_terms();
    if (cfg_ctrl[CTRL_REF_PB]) rows_met = (p.t >= p.d + p.e) && (7 * p.t >= prog_pb_need(p));
    else rows_met = short_interval() >= prog_ab_row(p);
    return cfg_ctrl[CTRL_REF_EN] && !(rows_met && p.sched);
  endfunction

  always @(posedge clk) begin
    logic [511:0] now_inputs;
    now_inputs = 512'({cfg_ctrl, cfg_ref1, cfg_ref_rate, tset_tick, tset_refiab, tset_refipb, tset_trfcab,
                      tset_trfcpb, tset_trpab, tset_trppb, tset_tpbr2pbr, cfg_txq, cfg_sched0, tset_trcd,
                      tset_tras, tset_trc, tset_trrd, tset_tfaw, tset_tccdl, tset_trtw, tset_twtrl,
                      tset_trtp, tset_twtp, tset_trdaact, tset_twraact, tset_tpbr2act, tset_rwin,
                      tset_caact, tset_cacol, tset_capre, tset_caref, tset_tppd, tset_tmrd, tset_tzqlat});
    if (!rst_n || now_inputs != prog_inputs_prev) prog_stable = 0;
    else if (prog_stable < UNMET_SETTLE) prog_stable++;
    prog_inputs_prev = now_inputs;
    if (rst_n) begin
      if (ev_prog_unmet !== (st_prog_unmet && !$past(st_prog_unmet)))
        fail($sformatf("PROG_UNMET event %0d with status %0d after %0d", ev_prog_unmet, st_prog_unmet,
                       $past(st_prog_unmet)));
      if (ev_prog_unmet) n_prog_rise++;
      if (prog_stable == UNMET_SETTLE) begin
        if (st_prog_unmet !== prog_expected())
          fail($sformatf("PROG_UNMET %0d, expected %0d", st_prog_unmet, prog_expected()));
        if (st_prog_unmet) n_prog_high++;
        else if (cfg_ctrl[CTRL_REF_EN]) n_prog_low++;
      end
    end
  end

  // Spacings drawn over the whole range that matters, with the scheduler
  // fields now and then at 0
  task automatic draw_progress_terms();
    tset_trcd    = 8'($urandom_range(30));
    tset_tras    = 8'($urandom_range(60));
    tset_trc     = 8'($urandom_range(100));
    tset_trrd    = 8'($urandom_range(12));
    tset_tfaw    = 8'($urandom_range(48));
    tset_tccdl   = 8'($urandom_range(8));
    tset_trtw    = 8'($urandom_range(24));
    tset_twtrl   = 8'($urandom_range(30));
    tset_trtp    = 8'($urandom_range(12));
    tset_twtp    = 8'($urandom_range(48));
    tset_trdaact = 8'($urandom_range(60));
    tset_twraact = 8'($urandom_range(80));
    tset_tpbr2act = 8'($urandom_range(12));
    tset_rwin    = 4'($urandom_range(7));
    tset_caact   = 2'($urandom);
    tset_cacol   = 2'($urandom);
    tset_capre   = 2'($urandom);
    tset_caref   = 2'($urandom);
    if ($urandom_range(99) < 8) tset_twtrl = 8'($urandom_range(255, 200));
    cfg_txq = 32'h0800_2004;
    cfg_txq[TXQ_STARVE_LSB+:TXQ_STARVE_W] = ($urandom_range(9) == 0) ? 16'd0 : 16'($urandom_range(4096, 1));
    cfg_sched0 = 32'h200C_1020;
    cfg_sched0[SCHED_BATCH_MIN_LSB+:SCHED_CNT_W] = ($urandom_range(9) == 0) ? 6'd0 : 6'($urandom_range(63, 1));
    cfg_sched0[SCHED_BATCH_MAX_LSB+:SCHED_CNT_W] = ($urandom_range(9) == 0) ? 6'd0 : 6'($urandom_range(63, 1));
  endtask

  // One programming of the progress condition. Kinds 1 and 2 put it exactly
  // on its row and one cycle outside, kind 3 on either side of the per-bank
  // spacing term, and kind 0 leaves it where the draw falls.
  task automatic draw_progress(bit pb, int kind);
    prog_terms_t p;
    int          need;
    int          tries;
    draw_progress_terms();
    if (kind == 0) begin
      if (pb) begin
        tset_tpbr2pbr = 8'($urandom_range(150, 2));
        tset_trfcpb   = 12'($urandom_range(900, 20));
      end else begin
        tset_trfcab = 12'($urandom_range(700, 20));
        tset_trpab  = 8'($urandom_range(40, 2));
        tset_tick   = 12'($urandom_range(4, 1));
        tset_refiab = 12'($urandom_range(1200, 100));
      end
      return;
    end
    cfg_txq[TXQ_STARVE_LSB+:TXQ_STARVE_W] = 16'd2048;
    if (cfg_sched0[SCHED_BATCH_MIN_LSB+:SCHED_CNT_W] == 6'd0) cfg_sched0[SCHED_BATCH_MIN_LSB+:SCHED_CNT_W] = 6'd12;
    if (cfg_sched0[SCHED_BATCH_MAX_LSB+:SCHED_CNT_W] == 6'd0) cfg_sched0[SCHED_BATCH_MAX_LSB+:SCHED_CNT_W] = 6'd32;
    if (!pb) begin
      // L is REFIAB cycles with one-cycle ticks and MR4 polling off
      tset_trfcab = 12'($urandom_range(700, 20));
      tset_trpab  = 8'($urandom_range(40, 2));
      tset_tick   = 12'd1;
      p = prog_terms();
      tset_refiab = 12'(prog_ab_row(p) - ((kind == 2) ? 1 : 0));
      n_prog_edge[0][kind-1]++;
      return;
    end
    // Per-bank: 7 * T against the need, with tRFCpb taking up the rest
    tries = 0;
    do begin
      if (tries > 0) draw_progress_terms();
      tset_tccdl   = 8'($urandom_range(6));
      tset_twtrl   = 8'($urandom_range(16));
      tset_trtw    = 8'($urandom_range(12));
      cfg_txq[TXQ_STARVE_LSB+:TXQ_STARVE_W] = 16'd2048;
      if (cfg_sched0[SCHED_BATCH_MIN_LSB+:SCHED_CNT_W] == 6'd0) cfg_sched0[SCHED_BATCH_MIN_LSB+:SCHED_CNT_W] = 6'd4;
      if (cfg_sched0[SCHED_BATCH_MAX_LSB+:SCHED_CNT_W] == 6'd0) cfg_sched0[SCHED_BATCH_MAX_LSB+:SCHED_CNT_W] = 6'd8;
      p = prog_terms();
      if (kind == 3) begin
        // Spacing term: T at D + E or one below, with room for the rest
        cfg_sched0[SCHED_BATCH_MIN_LSB+:SCHED_CNT_W] = 6'd1;
        cfg_sched0[SCHED_BATCH_MAX_LSB+:SCHED_CNT_W] = 6'd1;
        tset_trc      = 8'($urandom_range(10));
        tset_trcd     = 8'($urandom_range(10));
        tset_tccdl    = 8'($urandom_range(4));
        tset_twtrl    = 8'($urandom_range(8));
        tset_trtw     = 8'($urandom_range(8));
        tset_rwin     = 4'($urandom_range(3));
        p = prog_terms();
        tset_tpbr2pbr = 8'(p.d + p.e - $urandom_range(1));
        tset_trfcpb   = 12'($urandom_range(40, 2));
      end else begin
        tset_tpbr2pbr = 8'($urandom_range(255, p.d + p.e));
        tset_trfcpb   = 12'd0;
        p = prog_terms();
        need = prog_pb_need(p) - imax(0, int'(tset_trc));
        tset_trfcpb = 12'(imax(0, 7 * p.t - need + ((kind == 2) ? 1 : 0)));
      end
      p = prog_terms();
      tries++;
    end while (tries < 100 && (tset_tpbr2pbr == 8'd0 ||
               (kind == 3 && 7 * p.t < prog_pb_need(p)) ||
               (kind != 3 && (int'(tset_trfcpb) <= int'(tset_trc) || int'(tset_trfcpb) > 4095 ||
                               (7 * p.t >= prog_pb_need(p)) != (kind == 1)))));
    if (tries == 100) fail("no per-bank programming found at the progress row");
    if (kind == 3) n_prog_hole[(p.t >= p.d + p.e) ? 0 : 1]++;
    else n_prog_edge[1][kind-1]++;
  endtask

  // Timing values and window lengths drawn so that either side of the
  // condition is likely
  task automatic draw_condition();
    int span;
    int pp;
    pp = int'(cfg_ref0[REF_POSTPONE_LSB+:4]);
    span = pp + int'(cfg_ref0[REF_PULLIN_LSB+:4]);
    if (per_bank && 8 * pp - 1 < span) span = 8 * pp - 1;
    if (!per_bank && pp < span) span = pp;
    if (span < 0) span = 0;
    tset_trfcab   = 12'($urandom_range(700, 20));
    tset_trfcpb   = 12'($urandom_range(900, 20));
    tset_trpab    = 8'($urandom_range(40, 2));
    tset_trppb    = 8'($urandom_range(40, 2));
    tset_tpbr2pbr = 8'($urandom_range(150, 2));
    tset_tppd     = 8'($urandom_range(4));
    tset_tmrd     = 8'($urandom_range(20, 2));
    tset_tzqlat   = 8'($urandom_range(40, 2));
    tset_tcke     = 8'($urandom_range(10, 2));
    tset_txp      = 8'($urandom_range(10, 2));
    tset_txsr     = 12'($urandom_range(400, 2));
    cfg_ctrl[CTRL_REFPB_FAW] = 1'($urandom_range(1));
    cfg_maint_win = 32'd0;
    cfg_maint_win[WIN_SWITCH_LSB+:8] = 8'($urandom_range(span));
    cfg_maint_win[WIN_TRAIN_LSB+:8]  = 8'($urandom_range(span));
    cfg_maint_win[WIN_UPD_LSB+:8]    = 8'($urandom_range(span));
  endtask

  // ==========================================================================
  // Window handshake
  // ==========================================================================

  typedef enum int {
    PREP_IDLE,
    PREP_WAIT,
    PREP_WINDOW,
    PREP_DROP
  } prep_state_e;
  prep_state_e prep_state;
  longint      prep_timer;
  longint      prep_start;
  int          prep_win;
  real         prep_ticks;
  int          prep_delay;

  task automatic prep_cycle();
    real ticks_allowed;
    int  tick_cycles;
    tick_cycles = (tset_tick == 0) ? 1 : int'(tset_tick);
    if (prep_state != PREP_IDLE) prep_ticks += 1.0 / tick_cycles;
    case (prep_state)
      PREP_IDLE: begin
        if (ref_prep_done) fail("ref_prep_done without a request");
        if (prep_enable && model_on && $urandom_range(9999) < 4) begin
          // A window no longer than POSTPONE intervals can be covered for
          // every bank as well as for the debt.
          prep_win = $urandom_range((postpone < 3) ? int'(postpone) : 3, 0);
          ref_prep_win = 8'(prep_win);
          ref_prep_req = 1'b1;
          prep_start = cyc;
          prep_state = PREP_WAIT;
          // Half of the requesters open only after a wait of up to two
          // intervals, in the first cycle with the done flag high after it
          prep_delay = ($urandom_range(1) == 0) ? 0 :
              $urandom_range(int'(2.0 * ival_run * tick_cycles));
          n_prep++;
        end
      end
      PREP_WAIT: begin
        if (ref_prep_done && prep_delay == 0 && trace)
          $display("TRACE %0d window open, width %0d, model debt %0d", cyc, prep_win, debt_now());
        if (prep_delay > 0) begin
          prep_delay--;
          if (cyc - prep_start > 20000) fail("ref_prep_done never came");
        end else if (ref_prep_done) begin
          // Headroom restored: debt plus window within POSTPONE, or debt at
          // -PULLIN. Outside the condition a request pays a bounded number
          // of refreshes and may open short of it.
          if (!st_ref_unmet && debt_now() + longint'(prep_win) > postpone + 1 && debt_now() > 1 - pullin)
            fail($sformatf(
                 "prep done with debt %0d, window %0d, POSTPONE %0d", debt_now(), prep_win, postpone
                 ));
          if (cyc - prep_start > 8) n_prep_paid++;
          // The window is held for at most its programmed length, measured
          // in the shorter of the running and the next interval.
          ticks_allowed = prep_win * ((ival_run < interval_of(model_mult())) ? ival_run :
                                      real'(interval_of(model_mult()))) - 2.0;
          prep_timer = (ticks_allowed > 0.0) ?
              longint'($urandom_range(int'(ticks_allowed * tick_cycles))) : 0;
          ref_prep_open = 1'b1;
          prep_state = PREP_WINDOW;
        end else if (cyc - prep_start > 20000) begin
          fail("ref_prep_done never came");
        end
      end
      PREP_WINDOW: begin
        if (!ref_prep_done) fail("ref_prep_done fell inside the window");
        if (mreq_valid) fail("refresh request inside the window");
        if (prep_timer == 0) begin
          ref_prep_req  = 1'b0;
          ref_prep_open = 1'b0;
          prep_state    = PREP_DROP;
        end else begin
          prep_timer--;
        end
      end
      default: begin
        if (!ref_prep_done) prep_state = PREP_IDLE;
      end
    endcase
  endtask

  // ==========================================================================
  // Main cycle
  // ==========================================================================

  bit en_prev;
  always @(negedge clk) begin
    if (rst_n) begin
      traffic_state();
      sched_cycle();
      mrr_cycle();
      if (!directed) prep_cycle();
      if (!en_prev && cfg_ctrl[CTRL_REF_EN] && init_done && !directed) model_start();
      if (!(cfg_ctrl[CTRL_REF_EN] && init_done)) begin
        model_on = 1'b0;
        if (mreq_valid) fail("request while refresh is disabled");
      end
      en_prev = cfg_ctrl[CTRL_REF_EN] && init_done;
      model_step();
    end
  end

  // ==========================================================================
  // Phases
  // ==========================================================================

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_prep_idle();
    prep_enable = 1'b0;
    while (prep_state != PREP_IDLE) @(posedge clk);
  endtask

  task automatic disable_engine();
    wait_prep_idle();
    @(negedge clk);
    cfg_ctrl[CTRL_REF_EN] = 1'b0;
    wait_cycles(10);
  endtask

  task automatic configure(bit pb, int pp, int pi, int idle, bit mr4, int mr4_per, int refipb = 0,
                           int tick = 0, int refiab = 0);
    @(negedge clk);
    per_bank = pb;
    postpone = longint'(pp);
    pullin = longint'(pi);
    idle_limit = idle;
    mr4_enable = mr4;
    mr4_period = mr4_per;
    temp_code_limit = $urandom_range(7, 3);
    // In half of the runs the write that sets REF_EN also changes REF_PB, so
    // the engine must take the length of its first interval from that write.
    cfg_ctrl = 32'd0;
    cfg_ctrl[CTRL_REF_PB] = pb ^ 1'($urandom_range(1));
    cfg_ref0 = {16'd0, 8'(idle), 4'(pi), 4'(pp)};
    cfg_ref1 = {12'd0, mr4, 3'(temp_code_limit), 16'(mr4_per)};
    // Multipliers of 2 to 8 keep a quarter interval above the engine's own
    // command latency at these short test intervals.
    cfg_ref_rate = 32'd0;
    for (int c = 0; c < 8; c++) cfg_ref_rate[4*c+:4] = 4'($urandom_range(8, 2));
    tset_tick   = (tick != 0) ? 12'(tick) : 12'($urandom_range(12, 6));
    tset_refipb = (refipb != 0) ? 12'(refipb) : 12'($urandom_range(24, 16));
    tset_refiab = (refiab != 0) ? 12'(refiab) : 12'(8 * tset_refipb);
    refab_gap   = $urandom_range(40, 10);
    refpb_gap   = $urandom_range(10, 3);
    draw_condition();
    @(negedge clk);
    cfg_ctrl[CTRL_REF_PB] = pb;
    cfg_ctrl[CTRL_REF_EN] = 1'b1;
  endtask

  // Run a number of refresh intervals of the current mode
  task automatic run_intervals(int n);
    int cycles;
    cycles = n * int'(ival_run + 1) * ((tset_tick == 0) ? 1 : int'(tset_tick));
    wait_cycles(cycles);
  endtask

  // A set-point switch never falls inside another window
  task automatic change_tick();
    while (prep_state != PREP_IDLE) @(posedge clk);
    @(negedge clk);
    tset_tick = (tset_tick > 12'd8) ? tset_tick / 12'd2 : tset_tick * 12'd2;
    n_tick_change++;
  endtask

  // Polling pauses while headroom is restored and during a window
  task automatic check_mr4_count(real start_tick);
    real elapsed;
    int  expected;
    int  lowest;
    elapsed  = now_tick - start_tick;
    expected = int'(elapsed / mr4_period);
    lowest   = int'((elapsed - prep_ticks) / mr4_period) - 2;
    if (phase_mrr < lowest || phase_mrr > expected + 2)
      fail($sformatf("%0d MR4 reads in %f ticks, expected about %0d", phase_mrr, elapsed, expected
           ));
  endtask

  // ==========================================================================
  // Directed phases
  // ==========================================================================

  task automatic dir_configure(bit pb);
    disable_engine();
    @(negedge clk);
    directed = 1'b1;
    model_on = 1'b0;
    per_bank = pb;
    postpone = 3;
    pullin = 2;
    idle_limit = 4;
    mr4_enable = 1'b1;
    temp_code_limit = 7;
    dm_code_valid = model_code_valid;
    dm_code = model_code;
    dm_sr = 1'b0;
    cfg_ctrl = 32'd0;
    cfg_ctrl[CTRL_REF_PB] = pb;
    cfg_ref0 = {16'd0, 8'd4, 4'd2, 4'd3};
    cfg_ref1 = {12'd0, 1'b1, 3'd7, 16'd3};
    cfg_maint_win = 32'h0001_0101;
    cfg_ref_rate = 32'd0;
    for (int c = 0; c < 8; c++) cfg_ref_rate[4*c+:4] = 4'($urandom_range(8, 2));
    tset_tick   = 12'd6;
    tset_refipb = 12'd8;
    tset_refiab = 12'd32;
    refab_gap   = 2;
    refpb_gap   = 2;
    chan_idle = 1'b0;
    port_chunk_pend = 1'b0;
    txq_bank_work = 16'hFFFF;
    grant_unforced = 1'b0;
    dir_sync = 1'b0;
    @(negedge clk);
    cfg_ctrl[CTRL_REF_EN] = 1'b1;
  endtask

  task automatic dir_set_code(int c);
    int n;
    dir_code = c;
    for (n = 0; n < 20000 && !(dm_code_valid && dm_code == c); n++) @(negedge clk);
    if (n == 20000) fail($sformatf("MR4 code %0d never taken", c));
  endtask

  task automatic dir_intervals(int n);
    repeat (n) wait_cycles(dm_len * int'(tset_tick) + 2);
  endtask

  // Busy: queued work everywhere and only forced grants. Idle: the reverse.
  task automatic dir_traffic(bit busy);
    @(negedge clk);
    chan_idle = !busy;
    txq_bank_work = busy ? 16'hFFFF : 16'd0;
    grant_unforced = !busy;
  endtask

  // Wait for the negedge before a due edge at the given debt
  task automatic dir_wait_due(longint debt);
    int n;
    for (n = 0; n < 200000 && !(dm_due_next() && dm_debt == debt); n++) @(negedge clk);
    if (n == 200000) fail($sformatf("no due at debt %0d", debt));
  endtask

  task automatic dir_limits();
    dir_traffic(1'b1);
    dm_debt_max = -100;
    dir_intervals(int'(postpone) + 4);
    if (!per_bank && dm_debt_max != dm_limit())
      fail($sformatf("code %0d: debt reached %0d under traffic, limit %0d", dm_code, dm_debt_max, dm_limit()));
    dir_traffic(1'b0);
    dm_debt_min = 100;
    dir_intervals(int'(postpone + pullin) + 4);
    if (!per_bank && dm_debt_min != -pullin)
      fail($sformatf("code %0d: pull-in reached %0d, limit -%0d", dm_code, dm_debt_min, pullin));
    if (per_bank && dm_debt_min > -pullin)
      fail($sformatf("code %0d: pull-in reached only %0d", dm_code, dm_debt_min));
  endtask

  // A window raised in the cycle of the due that meets a limit
  task automatic dir_request_window(longint debt, int width);
    dir_wait_due(debt);
    ref_prep_win = 8'(width);
    ref_prep_req = 1'b1;
    n_dir_meet++;
    for (int n = 0; !ref_prep_done; n++) begin
      @(negedge clk);
      if (n > 20000) fail("ref_prep_done never came");
    end
  endtask

  task automatic dir_window(longint debt, int width);
    int hold;
    dir_request_window(debt, width);
    if (dm_debt + width > postpone && dm_debt > -pullin)
      fail($sformatf("window of %0d opened at debt %0d", width, dm_debt));
    ref_prep_open = 1'b1;
    hold = width * dm_len * int'(tset_tick) - 2 * int'(tset_tick);
    for (int n = 0; n < hold; n++) begin
      @(negedge clk);
      if (mreq_valid) fail("refresh request inside a window");
    end
    ref_prep_req  = 1'b0;
    ref_prep_open = 1'b0;
    wait_cycles(4);
  endtask

  // As above, but the requester first waits longer than one interval with
  // the done flag high, as a retraining does for tRFC of the last refresh,
  // and then opens in the first cycle with the flag high. Dues in the wait
  // must not eat into the room for the window.
  task automatic dir_window_gap(longint debt, int width);
    int gap;
    int hold;
    bit seen_drop;
    dir_request_window(debt, width);
    gap = (dm_len + 1) * int'(tset_tick) + 2;
    seen_drop = 1'b0;
    for (int n = 0; n < gap || !ref_prep_done; n++) begin
      @(negedge clk);
      if (!ref_prep_done) seen_drop = 1'b1;
      if (n > 20000) fail("ref_prep_done never came back");
    end
    if (seen_drop) n_dir_revoke++;
    if (dm_debt + longint'(dm_due_next()) + width > postpone && dm_debt > -pullin)
      fail($sformatf("window of %0d opened after a wait at debt %0d, due %0d", width, dm_debt,
                     dm_due_next()));
    ref_prep_open = 1'b1;
    hold = width * dm_len * int'(tset_tick);
    for (int n = 0; n < hold; n++) begin
      @(negedge clk);
      if (mreq_valid) fail("refresh request inside a window");
      if (!ref_prep_done) fail("ref_prep_done fell inside the window");
    end
    ref_prep_req  = 1'b0;
    ref_prep_open = 1'b0;
    wait_cycles(4);
  endtask

  // A window longer than POSTPONE requested right after a pull-in at
  // -PULLIN and ended after a few cycles, before or after the engine shows
  // the headroom (a self-refresh entry that is abandoned). The request must
  // leave no force behind it, so no refresh follows below the pull-in limit.
  task automatic dir_window_short(int hold);
    int n;
    dir_traffic(1'b0);
    for (n = 0; n < 200000 && !(dm_debt == -pullin && cyc - dm_last_grant < 4 && !dm_due_next()); n++)
      @(negedge clk);
    if (n == 200000) fail("no pull-in reached the limit");
    ref_prep_win = 8'(postpone + 1);
    ref_prep_req = 1'b1;
    repeat (hold) begin
      @(negedge clk);
      if (ref_prep_done) ref_prep_open = 1'b1;
    end
    @(negedge clk);
    ref_prep_req  = 1'b0;
    ref_prep_open = 1'b0;
    n_dir_short++;
    wait_cycles(40);
  endtask

  // A window held for two intervals more than it asked for, as when the
  // clock manager answers late. The debt may then pass POSTPONE (section
  // 12.4), and is paid back under the normal rules.
  task automatic dir_window_long(int width);
    int n;
    dir_traffic(1'b1);
    dir_intervals(int'(postpone) + 2);
    dir_request_window(dm_limit() - 1, width);
    ref_prep_open = 1'b1;
    dm_long_window = 1'b1;
    dm_long_debt = -100;
    for (n = 0; n < (width + 2) * dm_len * int'(tset_tick); n++) begin
      @(negedge clk);
      if (mreq_valid) fail("refresh request inside a window");
      if (dm_debt > dm_long_debt) dm_long_debt = dm_debt;
    end
    ref_prep_req  = 1'b0;
    ref_prep_open = 1'b0;
    for (n = 0; dm_long_window; n++) begin
      @(negedge clk);
      if (n > 20 * dm_len * int'(tset_tick)) fail("debt never came back below POSTPONE after a long window");
    end
    if (dm_long_debt > dm_limit()) n_dir_long++;
    wait_cycles(4);
  endtask

  // SRE in the cycle of the due that meets a limit, SRX with a tick
  task automatic dir_self_refresh(longint debt);
    dir_wait_due(debt);
    dir_slot_op  = MDC_OP_SRE;
    dir_slot_now = 1'b1;
    n_dir_meet++;
    // SRE is in the slot in the first cycle, and the engine stops after it
    @(negedge clk);
    repeat (200) begin
      @(negedge clk);
      if (mreq_valid) fail("refresh request in self-refresh");
    end
    while (!ref_tick) @(negedge clk);
    dir_slot_op  = MDC_OP_SRX;
    dir_slot_now = 1'b1;
    wait_cycles(2);
  endtask

  task automatic dir_meet();
    // Rate change in the cycle of a due at each limit
    dir_traffic(1'b1);
    dir_sync = 1'b1;
    dir_code = (dm_code + 3) % 8;
    dir_intervals(int'(postpone) + 3);
    dir_traffic(1'b0);
    dir_code = (dm_code + 5) % 8;
    dir_intervals(int'(postpone + pullin) + 3);
    dir_sync = 1'b0;

    // Switch, update and retraining windows at each limit
    for (int width = 1; width <= 3; width++) begin
      dir_traffic(1'b1);
      dir_intervals(int'(postpone) + 2);
      dir_window(dm_limit() - 1, width);
      dir_traffic(1'b0);
      dir_intervals(int'(postpone + pullin) + 2);
      dir_window(-pullin, width);
    end

    // Windows that open only after a wait of more than one interval
    for (int width = 1; width <= 3; width++) begin
      dir_traffic(1'b1);
      dir_intervals(int'(postpone) + 2);
      dir_window_gap(dm_limit() - 1, width);
    end

    // Short windows at the pull-in limit
    for (int hold = 0; hold < 8; hold++) dir_window_short(hold);

    // Windows held past their length
    for (int width = 1; width <= 3; width++) dir_window_long(width);

    // Self-refresh entry and exit at each limit
    dir_traffic(1'b1);
    dir_intervals(int'(postpone) + 2);
    dir_self_refresh(dm_limit() - 1);
    dir_intervals(int'(postpone) + 3);
    dir_traffic(1'b0);
    dir_intervals(int'(postpone + pullin) + 3);
    if (!per_bank) dir_self_refresh(-pullin);
    dir_intervals(int'(postpone + pullin) + 3);
  endtask

  // Another channel's refresh is joined under traffic only at its deadline
  task automatic dir_join();
    dir_traffic(1'b0);
    dir_intervals(int'(postpone + pullin) + 2);
    @(negedge clk);
    grant_unforced = 1'b0;
    chan_idle = 1'b0;
    txq_bank_work = 16'hFFFF;
    pair_on = 1'b1;
    pair_want = 1'b1;
    repeat (40) begin
      @(negedge clk);
      if (mreq_valid && mreq_op != MDC_OP_MRR && dm_debt <= 0) fail("pull-in of another channel joined under traffic");
    end
    pair_force = 1'b1;
    repeat (3) @(negedge clk);
    if (dm_debt > -pullin && !(mreq_valid && mreq_force)) fail("forced refresh of another channel not joined");
    pair_on = 1'b0;
    pair_want = 1'b0;
    pair_force = 1'b0;
  endtask

  // REF0.PULLIN lowered below the debt while pull-ins run. The new limit
  // takes effect from the next refresh (section 12.2), so at most the
  // refresh already requested goes below it, and pull-in resumes only once
  // the dues have brought the debt back inside.
  longint dir_refab_count;

  always @(posedge clk) begin
    if (!rst_n) dir_refab_count <= 0;
    else if (mreq_grant && (mreq_op == MDC_OP_REFAB)) dir_refab_count <= dir_refab_count + 1;
  end

  task automatic dir_pullin_lower();
    longint granted;
    longint below;
    int     n;
    dir_traffic(1'b0);
    @(negedge clk);
    pullin = 6;
    cfg_ref0[REF_PULLIN_LSB+:4] = 4'd6;
    for (n = 0; n < 200000 && !(dm_debt <= -3 && mreq_valid && mreq_op == MDC_OP_REFAB); n++) @(negedge clk);
    if (n == 200000) fail("no pull-in requested at debt -3 or below");
    cfg_ref0[REF_PULLIN_LSB+:4] = 4'd2;
    granted = dir_refab_count;
    below = 0;
    for (n = 0; n < 200000 && dm_debt < -2; n++) begin
      @(negedge clk);
      if (dir_refab_count != granted) begin
        below += dir_refab_count - granted;
        granted = dir_refab_count;
      end
    end
    if (n == 200000) fail("debt never came back inside the lowered pull-in limit");
    if (below > 1) fail($sformatf("%0d refreshes below the lowered pull-in limit", below));
    pullin = 2;
    dm_debt_min = 100;
    dir_intervals(4);
    if (dm_debt_min != -2) fail($sformatf("pull-in reached %0d after the limit was lowered to -2", dm_debt_min));
    $display("RESULT pull-in limit lowered: %0d refresh below the new limit", below);
  endtask

  // ==========================================================================
  // Per-bank windows at the window rows
  // ==========================================================================
  // Directed per-bank runs keep the last REFPB of every pair, so that the
  // deadline of section 12.6 is checked across the windows. The check allows
  // one tick for the tick phase.

  longint pair_last[8];
  bit     pair_check;
  longint pair_worst;
  int     n_pb_window[2];
  int     n_pb_forced_pre;

  longint refpb_count;
  int     refpb_pair;
  bit     refpb_force;

  always @(posedge clk) begin
    if (!rst_n || !(cfg_ctrl[CTRL_REF_EN] && init_done)) begin
      for (int p = 0; p < 8; p++) pair_last[p] = cyc;
    end else if (mreq_grant && (mreq_op == MDC_OP_REFPB)) begin
      pair_last[mreq_bank[2:0]] = cyc;
    end
    if (!rst_n) begin
      refpb_count = 0;
    end else if (mreq_grant && (mreq_op == MDC_OP_REFPB)) begin
      refpb_count++;
      refpb_pair  = int'(mreq_bank[2:0]);
      refpb_force = mreq_force;
    end
  end

  always @(negedge clk) begin
    longint limit;
    if (rst_n && pair_check) begin
      limit = 8 * (postpone + 1) * longint'(dm_len) * longint'(tset_tick) + longint'(tset_tick);
      for (int p = 0; p < 8; p++) begin
        if (cyc - pair_last[p] > pair_worst) pair_worst = cyc - pair_last[p];
        if (cyc - pair_last[p] > limit)
          fail($sformatf("pair %0d unrefreshed for %0d cycles, deadline %0d", p, cyc - pair_last[p], limit));
      end
    end
  end

  // An idle per-bank channel with intervals of 90 cycles and tpbR2pbR of 54,
  // PULLIN 8, and switch windows of field SWITCH_WIN. The requester asks for
  // the field plus one and holds each window for its programmed length.
  // Outside the window rows REF_UNMET must be set and every request must
  // still end; inside them every pair meets its deadline.
  task automatic dir_pb_window(int pp, int field, bit busy, int windows);
    bit outside;
    int wait_len;
    int hold;
    int n;
    disable_engine();
    @(negedge clk);
    directed = 1'b1;
    model_on = 1'b0;
    per_bank = 1'b1;
    postpone = pp;
    pullin = 8;
    idle_limit = 4;
    mr4_enable = 1'b0;
    dm_code_valid = 1'b0;
    dm_sr = 1'b0;
    cfg_ctrl = 32'd0;
    cfg_ctrl[CTRL_REF_PB] = 1'b1;
    cfg_ref0 = {16'd0, 8'd4, 4'd8, 4'(pp)};
    cfg_ref1 = 32'd0;
    tset_tick = 12'd30;
    tset_refipb = 12'd3;
    tset_refiab = 12'd24;
    tset_tpbr2pbr = 8'd54;
    tset_trppb = 8'd10;
    tset_trfcpb = 12'd100;
    tset_tras = 8'd20;
    tset_trtp = 8'd4;
    tset_twtp = 8'd10;
    tset_trdaact = 8'd20;
    tset_twraact = 8'd24;
    tset_trpab = 8'd10;
    tset_tppd = 8'd2;
    tset_tmrd = 8'd5;
    tset_tzqlat = 8'd8;
    tset_tcke = 8'd3;
    tset_txp = 8'd3;
    tset_txsr = 12'd60;
    cfg_maint_win = {24'd0, 8'(field)};
    refab_gap = 2;
    refpb_gap = 54;
    grant_unforced = 1'b0;
    dir_sync = 1'b0;
    @(negedge clk);
    cfg_ctrl[CTRL_REF_EN] = 1'b1;
    outside = unmet_expected();
    dir_traffic(busy);
    wait_cycles(UNMET_SETTLE + 8);
    if (st_ref_unmet !== outside)
      fail($sformatf("REF_UNMET %0d with POSTPONE %0d and SWITCH_WIN %0d, %0d expected", st_ref_unmet, pp, field,
                     outside));
    pair_worst = 0;
    pair_check = !outside;
    for (int w = 0; w < windows; w++) begin
      wait_len = $urandom_range(8 * (pp + 1) * 90);
      wait_cycles(wait_len);
      @(negedge clk);
      ref_prep_win = 8'(field + 1);
      ref_prep_req = 1'b1;
      for (n = 0; !ref_prep_done; n++) begin
        @(negedge clk);
        if (n > 64 * 90) fail($sformatf("headroom request of %0d intervals never ended (POSTPONE %0d)", field + 1, pp));
      end
      ref_prep_open = 1'b1;
      hold = field * 90;
      for (n = 0; n < hold; n++) begin
        @(negedge clk);
        if (mreq_valid) fail("refresh request inside a window");
      end
      ref_prep_req  = 1'b0;
      ref_prep_open = 1'b0;
      n_pb_window[outside]++;
    end
    wait_cycles(8 * (pp + 1) * 90);
    pair_check = 1'b0;
    $display("RESULT per-bank windows POSTPONE %0d SWITCH_WIN %0d %s: %0d windows, REF_UNMET %0d, longest pair age %0d cycles",
             pp, field, busy ? "busy" : "idle", windows, st_ref_unmet, pair_worst);
  endtask

  // A forced precharge paid for headroom is granted in the cycle in which
  // the window request falls (a retraining that yields to a switch). Its
  // refresh must still follow, forced, on the same pair. The debt is 0, so
  // only the window request forces the precharge.
  task automatic dir_forced_pre_drop();
    int n;
    int pair;
    longint count;
    dir_traffic(1'b0);
    dir_intervals(int'(postpone + pullin) + 2);
    dir_traffic(1'b1);
    dir_wait_due(-1);
    bank_tbl = 16'hFFFF;
    wait_cycles(3);
    @(negedge clk);
    ref_prep_win = 8'(postpone + 1);
    ref_prep_req = 1'b1;
    for (n = 0; !(slot_valid && slot_maint && (slot_op == MDC_OP_PRE)); n++) begin
      @(negedge clk);
      if (n > 2000) fail("no forced precharge for the headroom");
    end
    pair = int'(slot_bank[2:0]);
    ref_prep_req = 1'b0;
    count = refpb_count;
    for (n = 0; refpb_count == count; n++) begin
      @(negedge clk);
      if (n > 40) fail($sformatf("forced precharge of pair %0d not followed by its REFPB", pair));
    end
    if (refpb_pair != pair || !refpb_force)
      fail($sformatf("forced precharge of pair %0d followed by REFPB of pair %0d, force %0d", pair, refpb_pair,
                     refpb_force));
    n_pb_forced_pre++;
    wait_cycles(20);
  endtask

  initial begin
    real start;
    int  count;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    void'($urandom(seed));

    cfg_ctrl = 32'd0;
    cfg_ref0 = 32'h0000_2088;
    cfg_ref1 = 32'h0006_0010;
    cfg_ref_rate = 32'h1112_4888;
    tset_tick = 12'd8;
    tset_refiab = 12'd64;
    tset_refipb = 12'd8;
    tset_trfcab = 12'd100;
    tset_trfcpb = 12'd50;
    tset_trpab = 8'd10;
    tset_trppb = 8'd10;
    tset_tpbr2pbr = 8'd20;
    tset_tppd = 8'd2;
    tset_tmrd = 8'd5;
    tset_tzqlat = 8'd8;
    tset_tcke = 8'd3;
    tset_txp = 8'd3;
    tset_txsr = 12'd40;
    cfg_maint_win = 32'h0001_0101;
    draw_progress_terms();
    unmet_stable = 0;
    unmet_inputs_prev = '0;
    prog_stable = 0;
    prog_inputs_prev = '0;
    n_prog_defect = 0;
    init_done = 1'b0;
    chan_idle = 1'b1;
    port_chunk_pend = 1'b0;
    txq_bank_work = 16'd0;
    sched_bank_open = 16'd0;
    slot_valid = 1'b0;
    slot_op = MDC_OP_NOP;
    slot_bank = 4'd0;
    slot_ap = 1'b0;
    slot_maint = 1'b0;
    slot_mreq = 2'd0;
    pick_valid = 1'b0;
    pick_op = MDC_OP_NOP;
    pick_bank = 4'd0;
    pick_ap = 1'b0;
    mreq_grant = 1'b0;
    mrr_valid = 1'b0;
    mrr_mreq = 2'd0;
    mrr_data = 8'd0;
    mrr_err = 1'b0;
    ref_prep_req = 1'b0;
    ref_prep_win = 8'd0;
    ref_prep_open = 1'b0;
    bank_tbl = 16'd0;
    prep_state = PREP_IDLE;
    last_idle_ok_cyc = -100;
    traffic_kind = TRAFFIC_MIXED;
    grant_force_pct = 30;
    grant_free_pct = 20;
    traffic_pct = 50;
    prep_enable = 1'b0;
    check_pref = 1'b0;
    postpone = 8;
    pullin = 8;
    idle_limit = 32;

    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(5);

    // Disabled engine and missing INIT_DONE make no request
    configure(1'b0, 4, 4, 8, 1'b1, 4);
    wait_cycles(2000);
    if (n_mrr != 0 || n_refab != 0) fail("refresh activity before INIT_DONE");
    init_done = 1'b1;
    cfg_ctrl[CTRL_REF_EN] = 1'b0;
    wait_cycles(2000);
    if (n_mrr != 0 || n_refab != 0) fail("refresh activity with REF_EN at 0");

    // All-bank, mixed traffic, MR4 polling and windows
    configure(1'b0, $urandom_range(8, 1), $urandom_range(8, 0), $urandom_range(40, 0), 1'b1,
              $urandom_range(40, 8));
    traffic_kind = TRAFFIC_MIXED;
    prep_enable = 1'b1;
    phase_mrr = 0;
    prep_ticks = 0.0;
    wait_cycles(2);
    start = now_tick;
    run_intervals(40);
    change_tick();
    run_intervals(40);
    check_mr4_count(start);
    disable_engine();

    // All-bank under a load that never goes idle
    configure(1'b0, $urandom_range(8, 1), $urandom_range(8, 0), 16, 1'b0, 16);
    traffic_kind = TRAFFIC_BUSY;
    traffic_pct  = 90;
    prep_enable  = 1'b1;
    run_intervals(30);
    change_tick();
    run_intervals(30);
    disable_engine();

    // Per-bank, mixed traffic, MR4 polling and windows
    configure(1'b1, $urandom_range(8, 1), $urandom_range(8, 0), $urandom_range(40, 0), 1'b1,
              $urandom_range(60, 20));
    traffic_kind = TRAFFIC_MIXED;
    traffic_pct = 50;
    prep_enable = 1'b1;
    phase_mrr = 0;
    prep_ticks = 0.0;
    wait_cycles(2);
    start = now_tick;
    run_intervals(120);
    change_tick();
    run_intervals(120);
    check_mr4_count(start);
    disable_engine();

    // Per-bank under a load that never goes idle
    configure(1'b1, $urandom_range(8, 1), $urandom_range(8, 0), 16, 1'b0, 16);
    traffic_kind = TRAFFIC_BUSY;
    traffic_pct  = 90;
    prep_enable  = 1'b1;
    run_intervals(100);
    change_tick();
    run_intervals(100);
    disable_engine();

    // Per-bank pair choice against fixed queued work
    configure(1'b1, 8, 0, 16, 1'b0, 16);
    traffic_kind = TRAFFIC_STATIC;
    txq_bank_work = 16'($urandom) & 16'h00FF;
    txq_bank_work = txq_bank_work | (txq_bank_work << 8);
    traffic_pct = 60;
    prep_enable = 1'b0;
    check_pref = 1'b1;
    run_intervals(200);
    check_pref = 1'b0;
    disable_engine();

    // Directed limits at every rate code, then limits met by other events
    for (int pb = 0; pb < 2; pb++) begin
      dir_configure(pb[0]);
      for (int c = 0; c < 8; c++) begin
        dir_set_code(c);
        dir_limits();
      end
      dir_meet();
      if (pb == 0) dir_join();
      if (pb == 0) dir_pullin_lower();
      if (pb == 1) for (int k = 0; k < 4; k++) dir_forced_pre_drop();
    end
    $display("RESULT forced headroom precharges kept to their REFPB after the request fell %0d", n_pb_forced_pre);
    if (n_pb_forced_pre == 0) fail("no forced precharge outlived its window request");

    // Per-bank switch windows outside the window rows, and at their edge
    dir_pb_window(0, 5, 1'b0, 4);
    dir_pb_window(1, 7, 1'b0, 4);
    dir_pb_window(1, 6, 1'b0, 6);
    dir_pb_window(1, 6, 1'b1, 6);
    dir_pb_window(2, 9, 1'b1, 6);
    if (n_pb_window[0] == 0 || n_pb_window[1] == 0)
      fail("per-bank windows were not run on both sides of the window rows");
    $display("RESULT directed forced %0d met %0d withdrawn %0d", n_dir_force, n_dir_meet, n_dir_revoke);
    if (n_dir_force == 0) fail("no refresh at the postponement limit was timed");
    if (n_dir_revoke == 0) fail("no window lost its room while it waited to open");
    if (n_dir_short == 0) fail("no short window at the pull-in limit was run");
    $display("RESULT windows held past their length with the debt past POSTPONE %0d", n_dir_long);
    if (n_dir_long == 0) fail("no window held past its length took the debt past POSTPONE");
    disable_engine();
    directed = 1'b0;

    // Programming check on both sides of the condition, with the engine
    // still refreshing outside it
    configure(1'b1, 4, 4, 8, 1'b1, 16);
    traffic_kind = TRAFFIC_MIXED;
    traffic_pct = 50;
    prep_enable = 1'b0;
    for (int k = 0; k < 12; k++) begin
      @(negedge clk);
      if (k % 2 == 0) begin
        // Inside: long intervals, short timings, windows within the debt span
        tset_tpbr2pbr = 8'd4;
        tset_trppb    = 8'd4;
        tset_trfcpb   = 12'd40;
        tset_tras     = 8'd4;
        tset_trtp     = 8'd2;
        tset_twtp     = 8'd6;
        tset_trdaact  = 8'd8;
        tset_twraact  = 8'd10;
        tset_trpab    = 8'd4;
        tset_tppd     = 8'd1;
        tset_tmrd     = 8'd5;
        tset_tzqlat   = 8'd8;
        tset_tcke     = 8'd3;
        tset_txp      = 8'd3;
        tset_txsr     = 12'd16;
        cfg_ctrl[CTRL_REFPB_FAW] = 1'b0;
        cfg_maint_win = 32'h0001_0101;
      end else begin
        draw_condition();
        // Outside: tpbR2pbR at the shortest interval, or a window too long
        if (k % 4 == 1) tset_tpbr2pbr = 8'(tset_refipb * tset_tick);
        else cfg_maint_win[WIN_SWITCH_LSB+:8] = 8'd9;
      end
      count = n_refpb;
      run_intervals(24);
      if (n_refpb == count) fail("no refresh issued while REF_UNMET is tested");
    end
    disable_engine();

    // Restarts one cycle after a stop at an age force
    configure(1'b1, 0, 2, 16, 1'b0, 16);
    traffic_kind = TRAFFIC_BUSY;
    traffic_pct  = 90;
    prep_enable  = 1'b0;
    for (int k = 0; k < 8; k++) restart_at_age_force();
    disable_engine();

    // The programming of a deadline miss under the former all-bank row
    configure(1'b0, 2, 2, 32, 1'b0, 16, 0, 30, 2);
    traffic_kind = TRAFFIC_MIXED;
    traffic_pct = 50;
    prep_enable = 1'b0;
    defect_case();
    count = n_refab;
    run_intervals(8);
    if (n_refab == count) fail("no refresh issued in the defect case");
    disable_engine();

    // The progress row at the top set point
    configure(1'b0, 2, 2, 32, 1'b0, 16, 0, 1, 314);
    traffic_kind = TRAFFIC_MIXED;
    traffic_pct = 50;
    prep_enable = 1'b0;
    prog_defect_case();
    count = n_refab;
    run_intervals(4);
    if (n_refab == count) fail("no refresh issued in the progress case");
    disable_engine();

    // Deadline rows on both sides of each of their terms. The shortest
    // interval is REFIAB or REFIPB ticks with MR4 polling off, short enough
    // for every term to reach it.
    for (int pb = 0; pb < 2; pb++) begin
      if (pb == 0) begin
        count = $urandom_range(8, 6);
        configure(1'b0, 4, 4, 8, 1'b0, 16, 0, count, $urandom_range(520 / count, 240 / count + 1));
      end else begin
        configure(1'b1, 4, 4, 8, 1'b0, 16, $urandom_range(20, 9));
      end
      traffic_kind = TRAFFIC_MIXED;
      traffic_pct = 50;
      prep_enable = 1'b0;
      for (int r = 0; r < 2; r++) begin
        for (int lead = 0; lead < (pb ? 12 : 10); lead++) begin
          row_case(lead, 1'b0);
          row_case(lead, 1'b1);
        end
      end
      count = n_refab + n_refpb;
      run_intervals(4);
      if (n_refab + n_refpb == count) fail("no refresh issued while the deadline rows are tested");
      disable_engine();
    end

    // Progress condition in both modes, exactly at its rows and one cycle
    // outside them, with the engine refreshing throughout
    for (int pb = 0; pb < 2; pb++) begin
      configure(pb[0], 4, 4, 8, 1'b0, 16);
      traffic_kind = TRAFFIC_MIXED;
      traffic_pct = 50;
      prep_enable = 1'b0;
      for (int k = 0; k < 24; k++) begin
        @(negedge clk);
        draw_progress(pb[0], pb ? (k % 4) : (k % 3));
        count = n_refab + n_refpb;
        run_intervals(6);
        if (n_refab + n_refpb == count) fail("no refresh issued while PROG_UNMET is tested");
      end
      disable_engine();
    end

    // Coverage of the rules exercised
    $display("RESULT refab %0d refpb %0d forced %0d due %0d pullin %0d pre %0d", n_refab, n_refpb,
             n_forced, n_free, n_pullin, n_pre);
    $display("RESULT mrr %0d mrr_err %0d temp_high %0d prep %0d prep_paid %0d pref %0d ticks %0d",
             n_mrr, n_mrr_err, n_temp_high, n_prep, n_prep_paid, n_pref_checked, n_tick_change);
    if (n_forced == 0) fail("no forced refresh was exercised");
    if (n_pullin == 0) fail("no pull-in was exercised");
    if (n_refab == 0 || n_refpb == 0) fail("a refresh mode was not exercised");
    if (n_mrr == 0 || n_mrr_err == 0) fail("MR4 polling or discarded results not exercised");
    if (n_prep == 0) fail("no window handshake was exercised");
    if (n_pref_checked == 0) fail("pair choice was not checked");
    if (n_pre == 0) fail("no refresh precharge was exercised");
    $display("RESULT unmet rise %0d high %0d low %0d", n_unmet_rise, n_unmet_high, n_unmet_low);
    if (n_unmet_rise == 0 || n_unmet_high == 0 || n_unmet_low == 0)
      fail("REF_UNMET was not seen on both sides of the condition");
    $display("RESULT restarts at an age force %0d", n_restart);
    if (n_restart == 0) fail("the engine was never restarted at an age force");
    $display("RESULT deadline rows: all-bank inside %0d outside %0d, per-bank inside %0d outside %0d, outside only under the new rows %0d, defect case %0d",
             n_row_edge[0][0], n_row_edge[0][1], n_row_edge[1][0], n_row_edge[1][1], n_row_former, n_row_defect);
    for (int pb = 0; pb < 2; pb++) begin
      for (int lead = 0; lead < (pb ? 12 : 10); lead++) begin
        if (n_row_lead[pb][lead] < 2) fail($sformatf("row term %0d of mode %0d not put on both sides", lead, pb));
      end
    end
    if (n_row_defect == 0 || n_row_former == 0)
      fail("no programming inside the former rows was shown outside the new rows");
    $display("RESULT prog rise %0d high %0d low %0d, all-bank at row %0d below %0d, per-bank at row %0d beyond %0d, spacing met %0d short %0d",
             n_prog_rise, n_prog_high, n_prog_low, n_prog_edge[0][0], n_prog_edge[0][1], n_prog_edge[1][0],
             n_prog_edge[1][1], n_prog_hole[0], n_prog_hole[1]);
    if (n_prog_rise == 0 || n_prog_high == 0 || n_prog_low == 0)
      fail("PROG_UNMET was not seen on both sides of the condition");
    if (n_prog_defect == 0) fail("the progress case at the top set point did not run");
    if (n_prog_edge[0][0] == 0 || n_prog_edge[0][1] == 0 || n_prog_edge[1][0] == 0 || n_prog_edge[1][1] == 0 ||
        n_prog_hole[0] == 0 || n_prog_hole[1] == 0)
      fail("a progress row was not programmed on both of its edges");
    $display("PASS tb_refresh seed %0d", seed);
    $finish;
  end

endmodule
