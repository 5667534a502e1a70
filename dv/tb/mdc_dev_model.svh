// ============================================================================
// mdc_dev_model.svh : LPDDR5-class device model and timing checker
// ============================================================================

typedef class mdc_dev_cmd;
typedef class mdc_dev_miss;

class mdc_dev_model;

  // --------------------------------------------------------------------------
  // Configuration, set by the test
  // --------------------------------------------------------------------------
  string                name;
  bit                   bank16;
  bit                   refpb_faw;
  bit                   fatal_on_violation                  = 1'b1;
  bit                   verbose                             = 1'b0;
  bit                   check_col_row                       = 1'b0;
  bit                   track_misses                        = 1'b1;
  bit                   prea_tras_check                     = 1'b1;
  bit                   trace_dues                          = 1'b0;
  mdc_timing_set        tset                 [MDC_NUM_FSP];
  int unsigned          active_sp;

  // Refresh deadline settings, as programmed in CTRL, REF0, REF1 and REF_RATE
  bit                   ref_check_en;
  string                ref_check_off_reason;
  bit                   ref_pb_mode;
  int unsigned          ref_postpone;
  int                   ref_pullin;
  bit                   deadline_pullin                     = 1'b1;
  bit                   mr4_en;
  bit            [31:0] ref_rate                            = 32'h1112_4888;

  // --------------------------------------------------------------------------
  // Device state
  // --------------------------------------------------------------------------
  typedef enum int {
    PS_ACTIVE,
    PS_POWER_DOWN,
    PS_SELF_REFRESH
  } power_state_e;

  bit                   bank_open      [MDC_NUM_BANKS];
  bit           [ 15:0] bank_row       [MDC_NUM_BANKS];
  power_state_e         power_state;
  bit           [  7:0] mr             [            3]                     [256];
  bit           [  7:0] mr16;
  bit           [  7:0] mr4_value;
  bit           [  7:0] mr4_seen;

  bit           [255:0] mem[bit                         [MDC_CADDR_W-1:0]];
  bit           [ 31:0] mem_written[bit                 [MDC_CADDR_W-1:0]];

  // --------------------------------------------------------------------------
  // Check state
  // --------------------------------------------------------------------------
  mdc_dev_cmd           history        [            $];
  mdc_dev_cmd           faw_window     [            $];
  mdc_dev_cmd           last_act       [MDC_NUM_BANKS];
  mdc_dev_cmd           last_cmd;
  longint               last_ref_t     [MDC_NUM_BANKS];
  bit                   ref_overdue    [MDC_NUM_BANKS];
  longint               cur_period;
  longint               ref_due;
  longint               ref_issued;
  longint               debt_reported;
  longint               next_due_t;
  longint               prev_bank_refi;
  longint               rate_change_t;
  bit                   mr4_read;
  bit                   swap_pending;
  longint               swap_t;

  int                   fired[string];
  int                   violations;
  int                   commands;
  int                   on_first;
  mdc_dev_miss          misses         [            $];

  // Values of the command being checked
  longint               bound_t;
  string                bound_rule;
  longint               design_t;
  string                design_rule;

  // First legal cycle and binding rule of the last command, for loss accounting
  longint               last_first_cyc;
  string                last_rule;

  function new(string model_name);
    name = model_name;
    trace_dues = $test$plusargs("vt_trace");
    mr4_value = 8'h03;
    mr4_seen = 8'h03;
    reset_state();
  endfunction

  // --------------------------------------------------------------------------
  // Setup
  // --------------------------------------------------------------------------
  function void reset_state();
    foreach (bank_open[b]) begin
      bank_open[b]   = 1'b0;
      bank_row[b]    = 0;
      last_act[b]    = null;
      last_ref_t[b]  = 0;
      ref_overdue[b] = 1'b0;
    end
    power_state = PS_ACTIVE;
    history.delete();
    faw_window.delete();
    last_cmd = null;
  endfunction

  function void set_tset(int sp, mdc_timing_set s);
    tset[sp] = s.copy();
    widen_tick_den();
  endfunction

  function void set_active(int unsigned sp);
    if (tset[sp] == null) $fatal(1, "%s: set point %0d has no timing set", name, sp);
    active_sp = sp;
  endfunction

  // The PHY acknowledge of a switch. Refresh time follows the clock, so only
  // the timing set changes here.
  function void switch_active(int unsigned sp);
    set_active(sp);
  endfunction

  function void clock_acked();
  endfunction

  // The check of the refresh deadlines starts at time t, with every bank
  // refreshed. The dues follow the refresh engine from its own start, which
  // the port monitor reports (engine_started), so a check that starts a few
  // cycles away from the engine still counts the same dues. Without a port
  // monitor the engine is taken to start at t. A pull-in limit below 0 leaves
  // the pull-in check off.
  function void start_refresh_check(longint t, bit pb_mode, int unsigned postpone, int pullin = -1);
    ref_check_en  = 1'b1;
    ref_pb_mode   = pb_mode;
    ref_postpone  = postpone;
    ref_pullin    = pullin;
    debt_reported = 0;
    prev_bank_refi = 0;
    foreach (last_ref_t[b]) refreshed(b, t);
    if (!port_monitor) begin
      if (!have_phase) phase_unknown();
      start_trackers(t, 0, 0, pb_mode);
    end
    $display("%s: refresh deadline check on, %s refresh, postpone %0d, pull-in %0d, limit %0d ps, %0d due hypotheses",
             name, pb_mode ? "per-bank" : "all-bank", postpone, pullin, bank_limit_ps(), trackers.size());
  endfunction

  function void stop_refresh_check(string reason);
    ref_check_en         = 1'b0;
    ref_check_off_reason = reason;
    $display("%s: refresh deadline check off: %s", name, reason);
  endfunction

  // Load a set point's mode-register table into one device FSP, as after
  // an initialization that the test skipped.
  function void preload_mr(int fsp, mdc_timing_set s);
    for (int i = 0; i < s.mr_count && i < TSET_MR_ENTRIES; i++) mr[fsp][s.mr_addr[i]] = s.mr_op[i];
  endfunction

  // --------------------------------------------------------------------------
  // Violation reporting
  // --------------------------------------------------------------------------
  function void violation(string rule, string msg);
    if (!fired.exists(rule)) fired[rule] = 0;
    fired[rule]++;
    violations++;
    if (fatal_on_violation) $fatal(1, "%s: %s violated: %s", name, rule, msg);
    else if (verbose) $display("%s: %s violated: %s", name, rule, msg);
  endfunction

  function int count(string rule);
    return fired.exists(rule) ? fired[rule] : 0;
  endfunction

  function void clear_counts();
    fired.delete();
    violations = 0;
    misses.delete();
    commands = 0;
    on_first = 0;
  endfunction

  // --------------------------------------------------------------------------
  // Opcode classes
  // --------------------------------------------------------------------------
  static function string op_name(bit [4:0] op);
    case (op)
      MDC_OP_NOP:   return "NOP";
      MDC_OP_ACT:   return "ACT";
      MDC_OP_RD:    return "RD";
      MDC_OP_WR:    return "WR";
      MDC_OP_MWR:   return "MWR";
      MDC_OP_PRE:   return "PRE";
      MDC_OP_PREA:  return "PREA";
      MDC_OP_REFAB: return "REFAB";
      MDC_OP_REFPB: return "REFPB";
      MDC_OP_MRW:   return "MRW";
      MDC_OP_MRR:   return "MRR";
      MDC_OP_PDE:   return "PDE";
      MDC_OP_PDX:   return "PDX";
      MDC_OP_SRE:   return "SRE";
      MDC_OP_SRX:   return "SRX";
      MDC_OP_ZQS:   return "ZQS";
      MDC_OP_ZQL:   return "ZQL";
      default:      return $sformatf("OP%0d", op);
    endcase
  endfunction

  static function bit is_wr(bit [4:0] op);
    return op == MDC_OP_WR || op == MDC_OP_MWR;
  endfunction

  static function bit is_col(bit [4:0] op);
    return op == MDC_OP_RD || is_wr(op);
  endfunction

  static function bit is_mr(bit [4:0] op);
    return op == MDC_OP_MRW || op == MDC_OP_MRR;
  endfunction

  static function bit is_pre(bit [4:0] op);
    return op == MDC_OP_PRE || op == MDC_OP_PREA;
  endfunction

  function bit is_act_like(bit [4:0] op);
    return op == MDC_OP_ACT || (op == MDC_OP_REFPB && refpb_faw);
  endfunction

  static function int unsigned ca_cycles(bit [4:0] op, mdc_timing_set s);
    int unsigned v;
    case (op)
      MDC_OP_ACT:                       v = s.ca_act;
      MDC_OP_RD, MDC_OP_WR, MDC_OP_MWR: v = s.ca_col;
      MDC_OP_PRE, MDC_OP_PREA:          v = s.ca_pre;
      MDC_OP_REFAB, MDC_OP_REFPB:       v = s.ca_ref;
      MDC_OP_MRW, MDC_OP_MRR:           v = s.ca_mr;
      default:                          v = s.ca_oth;
    endcase
    return (v == 0) ? 1 : v;
  endfunction

  static function int unsigned max2(int unsigned a, int unsigned b);
    return (a > b) ? a : b;
  endfunction

  // How long after it a command can still constrain another, in cycles
  function int unsigned reach(mdc_dev_cmd c);
    mdc_timing_set s = c.ts;
    int unsigned   v = ca_cycles(c.op, s);
    case (c.op)
      MDC_OP_ACT: v = max2(v, max2(max2(s.trcd, s.tras), max2(max2(s.trc, s.trrd), s.tfaw)));
      MDC_OP_RD: v = max2(v, max2(max2(max2(s.tccdl, s.tccds), max2(s.trtw, s.trtp)), s.read_spacing()));
      MDC_OP_WR, MDC_OP_MWR:
      v = max2(v, max2(max2(max2(s.tccdl, s.tccds), max2(s.tccdmw, s.twtp)), max2(s.twtrl, s.twtrs)));
      MDC_OP_PRE: v = max2(v, max2(s.trppb, s.tppd));
      MDC_OP_PREA: v = max2(v, max2(s.trpab, s.tppd));
      MDC_OP_REFAB: v = max2(v, s.trfcab);
      MDC_OP_REFPB: begin
        v = max2(v, max2(max2(s.trfcpb, s.tpbr2pbr), s.tpbr2act));
        if (refpb_faw) v = max2(v, max2(s.trrd, s.tfaw));
      end
      MDC_OP_MRW, MDC_OP_MRR: v = max2(v, max2(max2(s.tmrw, s.tmrd), s.read_spacing()));
      MDC_OP_PDE: v = max2(v, s.tcke);
      MDC_OP_PDX: v = max2(v, s.txp);
      MDC_OP_SRE: v = max2(v, s.tsr);
      MDC_OP_SRX: v = max2(v, s.txsr);
      MDC_OP_ZQS: v = max2(v, s.tzqcal);
      MDC_OP_ZQL: v = max2(v, s.tzqlat);
      default: ;
    endcase
    if (is_col(c.op) && c.ap) v = max2(v, (c.op == MDC_OP_RD) ? s.trdaact : s.twraact);
    return v;
  endfunction

  // The controller swaps the timing set after the clock-manager handshake,
  // so the first command after it must wait tFC of the new set.
  function void mark_swap(longint t);
    swap_pending = 1'b1;
    swap_t       = t;
  endfunction

  // True while a command already issued still constrains a later one
  function bit constraints_pending(longint t);
    foreach (history[i]) if (history[i].horizon > t) return 1'b1;
    return 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Bank relations
  // --------------------------------------------------------------------------
  // A REFPB to bank b also refreshes bank b^8, so a REFPB relates to both.
  static function bit same_bank(mdc_dev_cmd a, mdc_dev_cmd b);
    if (a.op == MDC_OP_REFPB || b.op == MDC_OP_REFPB) return a.bank[2:0] == b.bank[2:0];
    return a.bank == b.bank;
  endfunction

  function bit same_group(mdc_dev_cmd a, mdc_dev_cmd b);
    if (bank16) return 1'b0;
    return a.bank[3:2] == b.bank[3:2];
  endfunction

  // --------------------------------------------------------------------------
  // One pairwise rule: b must be at or after a + value cycles of a's clock
  // --------------------------------------------------------------------------
  function void rule(mdc_dev_cmd a, mdc_dev_cmd b, int unsigned value, string field);
    longint need;
    if (value <= 1) return;
    need = a.t + longint'(value) * a.p;
    if (need > bound_t) begin
      bound_t    = need;
      bound_rule = field;
    end
    if (b.t < need)
      violation(field, $sformatf(
                "%s bank %0d cycle %0d after %s bank %0d cycle %0d, %0d cycles needed",
                op_name(
                    b.op
                ),
                b.bank,
                b.cyc,
                op_name(
                    a.op
                ),
                a.bank,
                a.cyc,
                value
                ));
  endfunction

  // A command that needs the bank-state change of the one before it is by
  // design never released earlier than two cycles after that command.
  function void design_floor(mdc_dev_cmd a, string what);
    longint need = a.t + 2 * a.p;
    if (need > design_t) begin
      design_t    = need;
      design_rule = what;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Every rule between an earlier command a and the new command b
  // --------------------------------------------------------------------------
  function void check_pair(mdc_dev_cmd a, mdc_dev_cmd b);
    mdc_timing_set s = a.ts;
    bit            same = same_bank(a, b);
    bit            group = same_group(a, b);

    // Command bus occupancy
    rule(a, b, ca_cycles(a.op, s), "CA occupancy");

    // Commands that hold every following command
    if (is_mr(a.op) && !is_mr(b.op)) rule(a, b, s.tmrd, "tMRD");
    if (is_mr(a.op) && is_mr(b.op)) rule(a, b, s.tmrw, "tMRW");
    if (a.op == MDC_OP_REFAB) rule(a, b, s.trfcab, "tRFCab");
    if (a.op == MDC_OP_PDX) rule(a, b, s.txp, "tXP");
    if (a.op == MDC_OP_SRX) rule(a, b, s.txsr, "tXSR");
    if (a.op == MDC_OP_ZQL) rule(a, b, s.tzqlat, "tZQLAT");

    // Power state and calibration pairs
    if (a.op == MDC_OP_PDE && b.op == MDC_OP_PDX) rule(a, b, s.tcke, "tCKE");
    if (a.op == MDC_OP_SRE && b.op == MDC_OP_SRX) rule(a, b, s.tsr, "tSR");
    if (a.op == MDC_OP_ZQS && b.op == MDC_OP_ZQL) rule(a, b, s.tzqcal, "tZQCAL");

    // Activate
    if (a.op == MDC_OP_ACT && is_col(b.op) && same) begin
      rule(a, b, s.trcd, "tRCD");
      design_floor(a, "own ACT");
    end
    if (a.op == MDC_OP_ACT && b.op == MDC_OP_PRE && same) rule(a, b, s.tras, "tRAS");
    if (a.op == MDC_OP_ACT && b.op == MDC_OP_ACT) rule(a, b, same ? s.trc : s.trrd, same ? "tRC" : "tRRD");
    if (refpb_faw && !same &&
        ((a.op == MDC_OP_REFPB && b.op == MDC_OP_ACT) ||
         (a.op == MDC_OP_ACT && b.op == MDC_OP_REFPB) ||
         (a.op == MDC_OP_REFPB && b.op == MDC_OP_REFPB)))
      rule(a, b, s.trrd, "tRRD");

    // Precharge to activate and refresh
    if (a.op == MDC_OP_PRE && same && (b.op == MDC_OP_ACT || b.op == MDC_OP_REFPB)) begin
      rule(a, b, s.trppb, "tRPpb");
      design_floor(a, "own PRE");
    end
    if (a.op == MDC_OP_PRE && (b.op == MDC_OP_REFAB || b.op == MDC_OP_SRE || b.op == MDC_OP_MRW)) begin
      rule(a, b, s.trppb, "tRPpb");
      design_floor(a, "own PRE");
    end
    if (a.op == MDC_OP_PREA &&
        (b.op == MDC_OP_ACT || b.op == MDC_OP_REFAB || b.op == MDC_OP_REFPB || b.op == MDC_OP_SRE ||
         b.op == MDC_OP_MRW)) begin
      rule(a, b, s.trpab, "tRPab");
      design_floor(a, "own PREA");
    end
    if (a.op == MDC_OP_PRE && b.op == MDC_OP_PDE) design_floor(a, "own PRE");
    if (a.op == MDC_OP_PREA && b.op == MDC_OP_PDE) design_floor(a, "own PREA");
    if (is_pre(a.op) && is_pre(b.op)) rule(a, b, s.tppd, "tPPD");

    // Read windows and bursts of the PHY must not overlap
    if ((a.op == MDC_OP_RD || a.op == MDC_OP_MRR) && (b.op == MDC_OP_RD || b.op == MDC_OP_MRR))
      rule(a, b, s.read_spacing(), "read spacing");

    // Column to column
    if (a.op == MDC_OP_RD && b.op == MDC_OP_RD) rule(a, b, group ? s.tccdl : s.tccds, group ? "tCCD_L" : "tCCD_S");
    if (is_wr(a.op) && is_wr(b.op)) rule(a, b, group ? s.tccdl : s.tccds, group ? "tCCD_L" : "tCCD_S");
    if (is_wr(a.op) && b.op == MDC_OP_MWR && a.bank == b.bank) rule(a, b, s.tccdmw, "tCCDMW");
    if (a.op == MDC_OP_RD && is_wr(b.op)) rule(a, b, s.trtw, "tRTW");
    if (is_wr(a.op) && b.op == MDC_OP_RD) rule(a, b, group ? s.twtrl : s.twtrs, group ? "tWTR_L" : "tWTR_S");

    // Column to precharge
    if ((b.op == MDC_OP_PRE && a.bank == b.bank && is_col(a.op)) || (b.op == MDC_OP_PREA && is_col(a.op))) begin
      if (a.op == MDC_OP_RD) rule(a, b, s.trtp, "tRTP");
      else rule(a, b, s.twtp, "tWTP");
    end

    // Auto-precharge
    if (is_col(a.op) && a.ap) begin
      bit hit = 1'b0;
      if ((b.op == MDC_OP_ACT || b.op == MDC_OP_PRE) && a.bank == b.bank) hit = 1'b1;
      if (b.op == MDC_OP_REFPB && same) hit = 1'b1;
      if (b.op == MDC_OP_PREA || b.op == MDC_OP_REFAB) hit = 1'b1;
      if (b.op == MDC_OP_SRE) hit = 1'b1;
      if (hit) begin
        if (a.op == MDC_OP_RD) rule(a, b, s.trdaact, "tRDA_ACT");
        else rule(a, b, s.twraact, "tWRA_ACT");
        if (b.op != MDC_OP_PRE && b.op != MDC_OP_PREA) design_floor(a, "own auto-precharge");
      end
    end

    // Per-bank refresh
    if (a.op == MDC_OP_REFPB) begin
      if (b.op == MDC_OP_ACT) rule(a, b, same ? s.trfcpb : s.tpbr2act, same ? "tRFCpb" : "tpbR2act");
      if (b.op == MDC_OP_REFAB) rule(a, b, s.trfcpb, "tRFCpb");
      if (b.op == MDC_OP_REFPB) rule(a, b, s.tpbr2pbr, "tpbR2pbR");
    end
  endfunction

  // --------------------------------------------------------------------------
  // Bank-state and power-state legality
  // --------------------------------------------------------------------------
  function bit all_closed();
    foreach (bank_open[b]) if (bank_open[b]) return 1'b0;
    return 1'b1;
  endfunction

  function void check_state(mdc_dev_cmd c);
    string where = $sformatf("%s bank %0d cycle %0d", op_name(c.op), c.bank, c.cyc);
    bit [3:0] pair = c.bank ^ 4'd8;

    if (c.op == MDC_OP_NOP || c.op > MDC_OP_ZQL) violation("opcode", where);

    if (power_state == PS_POWER_DOWN && c.op != MDC_OP_PDX) violation("command in power-down", where);
    if (power_state == PS_SELF_REFRESH && c.op != MDC_OP_SRX) violation("command in self-refresh", where);
    if (c.op == MDC_OP_PDX && power_state != PS_POWER_DOWN) violation("PDX outside power-down", where);
    if (c.op == MDC_OP_SRX && power_state != PS_SELF_REFRESH) violation("SRX outside self-refresh", where);

    case (c.op)
      MDC_OP_ACT: if (bank_open[c.bank]) violation("ACT to open bank", where);
      MDC_OP_PRE: if (!bank_open[c.bank]) violation("PRE to closed bank", where);
      MDC_OP_MRW: if (!all_closed()) violation("MRW with banks open", where);
      MDC_OP_RD, MDC_OP_WR, MDC_OP_MWR: begin
        if (!bank_open[c.bank]) violation("column to closed bank", where);
        else if (check_col_row && c.row != bank_row[c.bank])
          violation("column to wrong row", $sformatf("%s row %0h open row %0h", where, c.row, bank_row[c.bank]));
      end
      MDC_OP_REFAB: if (!all_closed()) violation("REFAB with banks open", where);
      MDC_OP_REFPB: begin
        if (c.bank[3]) violation("REFPB bank above 7", where);
        if (bank_open[c.bank] || bank_open[pair]) violation("REFPB with bank open", where);
      end
      MDC_OP_PDE: if (!all_closed()) violation("PDE with banks open", where);
      MDC_OP_SRE: if (!all_closed()) violation("SRE with banks open", where);
      default: ;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Mode registers
  // --------------------------------------------------------------------------
  function int fsp_wr();
    return int'(mr16[1:0]);
  endfunction

  function int fsp_op();
    return int'(mr16[3:2]);
  endfunction

  function void mode_write(bit [7:0] mra, bit [7:0] mrop, string where);
    if (mra == 16) begin
      if (mrop[1:0] > 2'd1 || mrop[3:2] > 2'd1 || mrop[7:4] != 4'd0)
        violation("MR16 operand", $sformatf("%s operand %02h, the device has FSP 0 and 1", where, mrop));
      mr16 = mrop;
    end else begin
      mr[fsp_wr()%3][mra] = mrop;
    end
  endfunction

  function bit [7:0] mode_read(bit [7:0] mra);
    if (mra == 16) return mr16;
    if (mra == 4) return mr4_value;
    return mr[fsp_wr()%3][mra];
  endfunction

  // The operating FSP must hold a set point's table.
  function int check_mr_table(mdc_timing_set s, string what);
    int bad = 0;
    for (int i = 0; i < s.mr_count && i < TSET_MR_ENTRIES; i++)
    if (mr[fsp_op()%3][s.mr_addr[i]] != s.mr_op[i]) begin
      bad++;
      violation("mode registers", $sformatf(
                "%s: FSP %0d MR%0d holds %02h, table has %02h",
                what,
                fsp_op(),
                s.mr_addr[i],
                mr[fsp_op()%3][s.mr_addr[i]],
                s.mr_op[i]
                ));
    end
    return bad;
  endfunction

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------
  static function bit [MDC_CADDR_W-1:0] key(bit [3:0] bank, bit [15:0] row, bit [5:0] col);
    return {bank, row, col};
  endfunction

  // Unwritten bytes read back as a function of their address.
  static function bit [7:0] fill_byte(bit [MDC_CADDR_W-1:0] k, int i);
    bit [31:0] h = {k, 6'(i)} * 32'h9E37_79B1;
    return h[31:24];
  endfunction

  function bit [255:0] read_chunk(bit [MDC_CADDR_W-1:0] k);
    bit [255:0] d;
    bit [ 31:0] w = mem_written.exists(k) ? mem_written[k] : '0;
    for (int i = 0; i < 32; i++) d[8*i+:8] = w[i] ? mem[k][8*i+:8] : fill_byte(k, i);
    return d;
  endfunction

  // A mask bit of 1 keeps the stored byte.
  function void write_chunk(bit [MDC_CADDR_W-1:0] k, bit [255:0] data, bit [31:0] mask);
    bit [255:0] d = read_chunk(k);
    bit [ 31:0] w = mem_written.exists(k) ? mem_written[k] : '0;
    for (int i = 0; i < 32; i++)
    if (!mask[i]) begin
      d[8*i+:8] = data[8*i+:8];
      w[i]      = 1'b1;
    end
    mem[k]         = d;
    mem_written[k] = w;
  endfunction

  // --------------------------------------------------------------------------
  // Refresh time
  // --------------------------------------------------------------------------
  // Refresh time is counted from the clock edges. Each cycle adds 1/TICK of
  // the set whose clock period it has, which is its length over the tick
  // length of section 5.1. The sum is kept exactly, in units of 1/tick_den
  // of a tick, with tick_den the least common multiple of every TICK given.
  //
  // The engine's tick phase is known from its last initialization (section
  // 12.1). Before the load of the active copy every cycle is a whole tick, so
  // the fraction is 0 at the load, and after it the sum stops for up to 10
  // cycles. One phase is kept for every delay that this allows. For every
  // phase and every cycle in which the engine can have started, one
  // hypothesis places the dues by the rule of section 12.1, and a limit is
  // broken only when every hypothesis breaks it. The tolerance is therefore
  // the following, and nothing more:
  //
  //   - the initialization stall, 0 to 10 cycles, and one cycle on each side
  //     of it for the load and the input register of clkm_ack
  //   - 0 to 2 cycles between the register write that starts the engine and
  //     its first counting cycle, and the same around an SRX
  //   - without a port monitor, or with no initialization seen, one tick
  //
  // The rounding at a TICK change moves a tick earlier by less than 2^-32 of
  // a tick for every swap, and the exact sums here step by at least
  // 1/tick_den, so that rounding cannot move a tick to another cycle while
  // tick_den times the number of swaps stays below 2^32.
  localparam int MR4_TAKE_EDGES = 4;
  localparam int EV_ANCHOR = 0;
  localparam int EV_START = 1;
  localparam int EV_STOP = 2;
  localparam int EV_RESET = 3;

  typedef struct {
    int     phase;
    longint start_t;
    bit     counting;
    int     since;
    int     length;
    longint dues;
    longint dues_lag;
    int     taken;
  } tracker_t;

  typedef struct {
    longint t;
    int     kind;
    int     lo;
    int     hi;
    bit     pb;
  } event_t;

  typedef struct {
    longint   arrive_t;
    longint   index;
    bit [7:0] value;
  } mr4_result_t;

  bit                   port_monitor;
  bit                   have_phase;
  bit                   anchor_pending;
  int                   anchor_lo;
  int                   anchor_hi;
  longint               tick_den = 1;
  longint               tick_sum;
  longint               phase_next     [$];
  bit                   phase_fired    [$];
  bit                   phase_fired_prev [$];
  longint               edge_index;
  longint               last_edge_t = -1;
  longint               prev_edge_t = -1;
  event_t               events         [$];
  event_t               deferred       [$];
  tracker_t             trackers       [$];
  bit                   trackers_dirty;
  int                   tracker_limit = 4096;
  mr4_result_t          mr4_results    [$];
  int                   mr4_indexed;
  int                   mr4_applied;
  int                   mr4_base;
  bit                   engine_on;
  bit                   engine_pb;
  int                   hypotheses_max;
  longint               dues_checked;
  longint               pullins_checked;

  static function longint gcd(longint a, longint b);
    while (b != 0) begin
      longint r = a % b;
      a = b;
      b = r;
    end
    return a;
  endfunction

  static function longint tick_of(mdc_timing_set s);
    return (s.tick == 0) ? 1 : longint'(s.tick);
  endfunction

  // Every TICK given divides tick_den. The sums are scaled when it grows.
  function void widen_tick_den();
    longint den = tick_den;
    longint f;
    foreach (tset[sp]) if (tset[sp] != null) den = den / gcd(den, tick_of(tset[sp])) * tick_of(tset[sp]);
    if (den == tick_den) return;
    if (den > (longint'(1) << 40)) $fatal(1, "%s: TICK values need a common denominator of %0d", name, den);
    f = den / tick_den;
    tick_sum *= f;
    foreach (phase_next[i]) phase_next[i] *= f;
    tick_den = den;
  endfunction

  // Set point whose clock has period p, the active one where several match
  function int clock_set(longint p);
    if (tset[active_sp] != null && longint'(tset[active_sp].period_ps) == p) return int'(active_sp);
    foreach (tset[sp]) if (tset[sp] != null && longint'(tset[sp].period_ps) == p) return sp;
    return -1;
  endfunction

  // Section 5.1: TICK periods last the same time in every set. The periods
  // of the testbench are whole ps, so each product may be off by half a ps
  // per cycle of its tick. Only the two sets of a clock change that meets a
  // running refresh check are compared, because a test may leave sets it
  // never switches to unmatched.
  function void check_tick_lengths(int a, int b);
    if (a != b && tset[a] != null && tset[b] != null && tset[a].period_ps != 0 && tset[b].period_ps != 0) begin
      longint la = tick_of(tset[a]) * longint'(tset[a].period_ps);
      longint lb = tick_of(tset[b]) * longint'(tset[b].period_ps);
      longint diff = (la > lb) ? la - lb : lb - la;
      if (2 * diff > tick_of(tset[a]) + tick_of(tset[b]))
        violation("tick length", $sformatf("TICK of set %0d lasts %0d ps and of set %0d %0d ps (section 5.1)", a, la,
                                          b, lb));
    end
  endfunction

  // Every phase of one tick, for a start with no initialization seen
  function void phase_unknown();
    longint w = tick_den / tick_of(tset[active_sp]);
    phase_next.delete();
    phase_fired.delete();
    phase_fired_prev.delete();
    for (longint j = 1; j <= tick_of(tset[active_sp]); j++) begin
      phase_next.push_back(tick_sum + j * w);
      phase_fired.push_back(1'b0);
      phase_fired_prev.push_back(1'b0);
    end
    have_phase = 1'b1;
  endfunction

  // Add the cycle that ended at this edge
  int clock_sp_q = -1;

  function void advance_time(longint t, longint p);
    int     sp = clock_set(p);
    longint w;
    if (sp < 0) begin
      if (engine_on && ref_check_en)
        violation("refresh tick", $sformatf("a cycle of %0d ps ending at %0d ps has the period of no timing set", p, t));
      if (tset[active_sp] == null) return;
      sp = int'(active_sp);
    end
    if (sp != clock_sp_q && clock_sp_q >= 0 && engine_on && ref_check_en) check_tick_lengths(clock_sp_q, sp);
    clock_sp_q = sp;
    w = tick_den / tick_of(tset[sp]);
    if (anchor_pending) begin
      tick_sum = 0;
      phase_next.delete();
      phase_fired.delete();
      phase_fired_prev.delete();
      for (int d = anchor_lo; d <= anchor_hi; d++) begin
        phase_next.push_back(tick_den + longint'(d) * w);
        phase_fired.push_back(1'b0);
        phase_fired_prev.push_back(1'b0);
      end
      anchor_pending = 1'b0;
      have_phase     = 1'b1;
    end
    tick_sum += w;
    foreach (phase_next[i]) begin
      phase_fired_prev[i] = phase_fired[i];
      phase_fired[i]      = tick_sum >= phase_next[i];
      if (phase_fired[i]) phase_next[i] += tick_den;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Due hypotheses
  // --------------------------------------------------------------------------
  function int unsigned tracker_scale(tracker_t k);
    if (!mr4_en || k.taken <= mr4_base) return 4;
    return code_scale(ref_rate, mr4_results[k.taken-1].value);
  endfunction

  function int tracker_interval(tracker_t k);
    mdc_timing_set s = tset[active_sp];
    int unsigned   base = engine_pb ? s.refipb : s.refiab;
    int            n = int'((base * tracker_scale(k)) / 4);
    return (n < 1) ? 1 : n;
  endfunction

  // A code applies to intervals that start at a due whose tick is counted
  // five or more cycles after the cycle of beat 0 (section 12.1). A tick
  // counted in the cycle that starts at edge e qualifies when e is four or
  // more edges after arrive_t, the edge that ends the cycle of beat 0.
  function void take_codes(ref tracker_t k);
    while (k.taken < mr4_results.size() && mr4_results[k.taken].index >= 0 &&
           edge_index >= mr4_results[k.taken].index + MR4_TAKE_EDGES)
      k.taken++;
  endfunction

  function void count_tick(ref tracker_t k);
    k.since++;
    if (k.since < k.length) return;
    if (power_state != PS_SELF_REFRESH) k.dues++;
    k.since = 0;
    take_codes(k);
    k.length       = tracker_interval(k);
    trackers_dirty = 1'b1;
  endfunction

  // One tracker at the current edge. A tracker made after the edge was
  // processed catches up on the ticks of this edge and the one before.
  function void step_tracker(ref tracker_t k, input longint t, input bit late);
    if (!k.counting) begin
      if (t < k.start_t) return;
      k.counting = 1'b1;
      k.since    = 0;
      take_codes(k);
      k.length = tracker_interval(k);
      if (late && k.start_t <= prev_edge_t && phase_fired_prev[k.phase]) count_tick(k);
    end
    if (phase_fired[k.phase]) count_tick(k);
  endfunction

  function void add_tracker(tracker_t k);
    step_tracker(k, last_edge_t, 1'b1);
    trackers.push_back(k);
    trackers_dirty = 1'b1;
  endfunction

  // Hypotheses that agree from here on are merged.
  function void merge_trackers();
    bit       seen[string];
    tracker_t kept[$];
    if (!trackers_dirty) return;
    foreach (trackers[i]) begin
      tracker_t k = trackers[i];
      string key = $sformatf("%0d %0d %0d %0d %0d %0d %0d %0d", k.phase, k.counting, k.counting ? 0 : k.start_t,
                             k.since, k.length, k.dues, k.dues_lag, k.taken);
      if (seen.exists(key)) continue;
      seen[key] = 1'b1;
      kept.push_back(k);
    end
    trackers = kept;
    trackers_dirty = 1'b0;
    if (trackers.size() > hypotheses_max) hypotheses_max = trackers.size();
    if (trackers.size() > tracker_limit) $fatal(1, "%s: %0d refresh due hypotheses", name, trackers.size());
  endfunction

  // The engine starts in one of the cycles lo to hi after edge t.
  function void start_trackers(longint t, int lo, int hi, bit pb);
    engine_on  = 1'b1;
    engine_pb  = pb;
    ref_due    = 0;
    ref_issued = 0;
    trackers.delete();
    foreach (phase_next[ph])
    for (int x = lo; x <= hi; x++) begin
      tracker_t k;
      k.phase    = ph;
      k.start_t  = t + longint'(x) * cur_period;
      k.counting = 1'b0;
      k.since    = 0;
      k.length   = 0;
      k.dues     = 0;
      k.dues_lag = 0;
      k.taken    = mr4_base;
      add_tracker(k);
    end
    merge_trackers();
  endfunction

  // At SRX the debt restarts at 0. The interval either restarts in one of
  // the cycles around the SRX or runs on, so both are kept.
  function void srx_trackers(longint t);
    tracker_t old[$] = trackers;
    ref_issued = 0;
    trackers.delete();
    foreach (old[i]) begin
      tracker_t k = old[i];
      k.dues     = 0;
      k.dues_lag = 0;
      trackers.push_back(k);
      for (int x = -1; x <= 1; x++) begin
        k.counting = 1'b0;
        k.start_t  = t + longint'(x) * cur_period;
        add_tracker(k);
      end
    end
    trackers_dirty = 1'b1;
    merge_trackers();
  endfunction

  // --------------------------------------------------------------------------
  // Port monitor events
  // --------------------------------------------------------------------------
  // Each event is taken at the edge of its time, after the cycle that ended
  // there, whichever process runs first at that edge.
  function void post(int kind, int lo = 0, int hi = 0, bit pb = 1'b0);
    event_t e;
    port_monitor = 1'b1;
    e.t    = $time;
    e.kind = kind;
    e.lo   = lo;
    e.hi   = hi;
    e.pb   = pb;
    if (last_edge_t == e.t) apply_event(e);
    else events.push_back(e);
  endfunction

  function void apply_event(event_t e);
    case (e.kind)
      EV_ANCHOR: begin
        anchor_pending = 1'b1;
        anchor_lo      = e.lo;
        anchor_hi      = e.hi;
        engine_on      = 1'b0;
        trackers.delete();
      end
      EV_START: begin
        // The phases of an anchor at this edge are made with the next cycle.
        if (anchor_pending) begin
          deferred.push_back(e);
          return;
        end
        if (!have_phase) phase_unknown();
        start_trackers(e.t, e.lo, e.hi, e.pb);
        if (trace_dues)
          $display("%s: refresh engine starts %0d to %0d cycles after %0d ps, %0d due hypotheses", name, e.lo, e.hi,
                   e.t, trackers.size());
      end
      EV_STOP: begin
        engine_on = 1'b0;
        trackers.delete();
      end
      default: begin
        engine_on  = 1'b0;
        have_phase = 1'b0;
        trackers.delete();
        phase_next.delete();
        phase_fired.delete();
        phase_fired_prev.delete();
        mr4_base = mr4_results.size();
      end
    endcase
  endfunction

  // The load of the active copy by initialization, lo to hi cycles before
  // the tick sum starts from a whole number
  function void tick_anchor(int lo, int hi);
    post(EV_ANCHOR, lo, hi);
  endfunction

  function void engine_started(int lo, int hi, bit pb);
    post(EV_START, lo, hi, pb);
  endfunction

  function void engine_stopped();
    post(EV_STOP);
  endfunction

  function void block_reset();
    post(EV_RESET);
  endfunction

  // --------------------------------------------------------------------------
  // Refresh deadlines
  // --------------------------------------------------------------------------
  // Multiplier E of the refresh-rate code the controller last read, 4 until
  // the first MR4 result or with polling off
  function int unsigned rate_scale();
    int unsigned e;
    if (!mr4_en || !mr4_read) return 4;
    e = int'(ref_rate[4*int'(mr4_seen[2:0])+:4]);
    return (e == 0) ? 1 : e;
  endfunction

  // Tick length of the active set
  function longint tick_ps();
    mdc_timing_set s = tset[active_sp];
    return tick_of(s) * ((s.period_ps != 0) ? longint'(s.period_ps) : cur_period);
  endfunction

  // One refresh interval of the current mode, in ps
  function longint interval_ps();
    return scaled_interval_ps(rate_scale());
  endfunction

  function longint scaled_interval_ps(int unsigned scale);
    mdc_timing_set s = tset[active_sp];
    int unsigned   base = ref_pb_mode ? s.refipb : s.refiab;
    return longint'((base * scale) / 4) * tick_ps();
  endfunction

  static function int unsigned code_scale(bit [31:0] rate, bit [7:0] value);
    int unsigned e = int'(rate[4*int'(value[2:0])+:4]);
    return (e == 0) ? 1 : e;
  endfunction

  // Longest gap a bank may see without refresh. Bank ages are measured in
  // time with one tick of tolerance, and the longer of the old and new
  // intervals while a new code settles (section 12.6).
  function longint bank_limit_ps();
    longint refi = interval_ps() * (ref_pb_mode ? 8 : 1);
    if (refi < prev_bank_refi) refi = prev_bank_refi;
    return refi * (longint'(ref_postpone) + 1) + tick_ps();
  endfunction

  function void refreshed(int bank, longint t);
    last_ref_t[bank]  = t;
    ref_overdue[bank] = 1'b0;
  endfunction

  // A refresh never takes the debt below -PULLIN (section 12.2). The check
  // fails only when the debt of every hypothesis, with the dues counted up
  // to this command's cycle, is below the limit.
  function void check_pullin(longint t, string where);
    longint most;
    if (!ref_check_en || ref_pullin < 0 || !engine_on || trackers.size() == 0) return;
    most = trackers[0].dues_lag - ref_issued;
    foreach (trackers[i]) if (trackers[i].dues_lag - ref_issued > most) most = trackers[i].dues_lag - ref_issued;
    pullins_checked++;
    if (most < -longint'(ref_pullin))
      violation("refresh pull-in", $sformatf(
                "%s takes the debt to %0d in every hypothesis, pull-in limit %0d", where, most, ref_pullin));
  endfunction

  // The debt never exceeds POSTPONE, or 1 while POSTPONE is 0 (section
  // 12.2). A due is compared with the commands up to the cycle in which it
  // is counted.
  function void check_debt();
    longint least;
    longint limit = (ref_postpone == 0) ? 1 : longint'(ref_postpone);
    if (!ref_check_en || !engine_on || power_state == PS_SELF_REFRESH || trackers.size() == 0) return;
    least = trackers[0].dues_lag - ref_issued;
    foreach (trackers[i]) if (trackers[i].dues_lag - ref_issued < least) least = trackers[i].dues_lag - ref_issued;
    dues_checked++;
    if (least > limit && least > debt_reported) begin
      debt_reported = least;
      violation("refresh debt", $sformatf("%0d refreshes due and not issued in every hypothesis, postpone limit %0d",
                                          least, ref_postpone));
    end
  endfunction

  // A refresh of banks that have reached their deadline may take the debt
  // past the pull-in limit, in either mode (section 12.2). A bank counts as
  // there within one round of intervals of the limit of section 12.6.
  function bit near_deadline(int bank, longint t);
    longint round = interval_ps() * (ref_pb_mode ? 8 : 1);
    return t - last_ref_t[bank] > bank_limit_ps() - round - tick_ps();
  endfunction

  // The fewest dues of any hypothesis, and the earliest time at which that
  // count can rise, for the tests that wait on the debt
  function void update_due_view(longint t);
    longint least = -1;
    longint soonest = t + (longint'(1) << 50);
    foreach (trackers[i]) if (least < 0 || trackers[i].dues < least) least = trackers[i].dues;
    foreach (trackers[i])
    if (trackers[i].dues == least && trackers[i].counting) begin
      longint left = longint'(trackers[i].length - trackers[i].since - 1) * tick_den + phase_next[trackers[i].phase] -
                     tick_sum;
      longint at = t + (left / tick_den) * tick_ps() + ((left % tick_den) * tick_ps()) / tick_den;
      if (at < soonest) soonest = at;
    end
    if (least < 0) least = 0;
    if (trace_dues && least != ref_due)
      $display("%s: due %0d at %0d ps, %0d issued, %0d hypotheses", name, least, t, ref_issued, trackers.size());
    ref_due    = least;
    next_due_t = soonest;
  endfunction

  // Called at every rising edge, with the length of the cycle that ended
  function void tick(longint t, longint p);
    longint limit;
    cur_period  = p;
    edge_index++;
    prev_edge_t = last_edge_t;
    last_edge_t = t;

    check_debt();
    foreach (trackers[i]) trackers[i].dues_lag = trackers[i].dues;
    advance_time(t, p);
    index_results(t);
    apply_results(t);
    foreach (trackers[i]) begin
      tracker_t k = trackers[i];
      step_tracker(k, t, 1'b0);
      trackers[i] = k;
    end
    while (deferred.size() > 0) apply_event(deferred.pop_front());
    while (events.size() > 0 && events[0].t <= t) apply_event(events.pop_front());
    merge_trackers();
    update_due_view(t);

    if (!ref_check_en || power_state == PS_SELF_REFRESH) return;
    limit = bank_limit_ps();
    foreach (last_ref_t[b])
    if (!ref_overdue[b] && t > last_ref_t[b] + limit) begin
      ref_overdue[b] = 1'b1;
      violation("refresh deadline", $sformatf(
                "bank %0d not refreshed for %0d ps, limit %0d ps", b, t - last_ref_t[b], limit));
    end
  endfunction

  // Device temperature, as the refresh-rate code in MR4 OP[2:0]
  function void set_temperature(bit [2:0] code);
    if (verbose || code != mr4_value[2:0]) $display("%s: MR4 refresh-rate code %0d", name, code);
    mr4_value[2:0] = code;
  endfunction

  // An MR4 result is handed over by the PHY with the time of the edge that
  // ends the cycle of its beat 0.
  function void mr4_result(bit [7:0] value, longint arrive_t);
    mr4_result_t r;
    r.arrive_t = arrive_t;
    r.index    = -1;
    r.value    = value;
    mr4_results.push_back(r);
  endfunction

  function void index_results(longint t);
    while (mr4_indexed < mr4_results.size() && mr4_results[mr4_indexed].arrive_t <= t) begin
      mr4_results[mr4_indexed].index = edge_index;
      mr4_indexed++;
    end
  endfunction

  // A result changes the multiplier. The longer of the old and new bank
  // intervals applies to the deadline check while the change settles.
  function void new_rate(bit [7:0] value, longint t);
    longint old_refi = interval_ps() * (ref_pb_mode ? 8 : 1);
    mr4_seen = value;
    mr4_read = 1'b1;
    if (interval_ps() * (ref_pb_mode ? 8 : 1) != old_refi) begin
      if (old_refi > prev_bank_refi) prev_bank_refi = old_refi;
      rate_change_t = t;
    end
  endfunction

  // The code for the bank deadlines and the tests, taken at the same point
  // as the dues take it
  function void apply_results(longint t);
    while (mr4_applied < mr4_indexed && edge_index >= mr4_results[mr4_applied].index + MR4_TAKE_EDGES) begin
      new_rate(mr4_results[mr4_applied].value, t);
      mr4_applied++;
    end
    if (prev_bank_refi != 0 && t > rate_change_t + 2 * prev_bank_refi * (longint'(ref_postpone) + 1))
      prev_bank_refi = 0;
  endfunction

  // --------------------------------------------------------------------------
  // A command on the slot at time t of a cycle of length p
  // --------------------------------------------------------------------------
  // Returns the MR value for MRR.
  function bit [7:0] command(bit [4:0] op, bit [3:0] bank, bit [15:0] row, bit [5:0] col, bit ap, bit [7:0] mra,
                             bit [7:0] mrop, longint t, longint p, longint cyc);
    mdc_dev_cmd       c = new();
    longint           design_cyc;
    bit         [7:0] result = 8'h00;
    string            where;

    c.op   = op;
    c.bank = bank;
    c.row  = row;
    c.col  = col;
    c.ap   = is_col(op) ? ap : 1'b0;
    c.mra  = mra;
    c.mrop = mrop;
    c.t    = t;
    c.p    = p;
    c.cyc  = cyc;
    c.ts   = tset[active_sp];
    if (c.ts == null) $fatal(1, "%s: command before a timing set was given", name);
    c.horizon = t + longint'(reach(c)) * p;
    where = $sformatf("%s bank %0d cycle %0d", op_name(op), bank, cyc);
    commands++;
    if (verbose) $display("%s: %s at %0d ps, period %0d ps", name, where, t, p);

    // Timing rules against every command still in reach
    bound_t     = 0;
    bound_rule  = "";
    design_t    = 0;
    design_rule = "";
    // A command stays in the history until the previous command is past its
    // reach, so that a command issued after a gap still finds the rule that
    // bound it. An older command binds no later than the slot after the
    // previous one.
    while (history.size() > 0 && last_cmd != null && history[0].horizon < last_cmd.t) void'(history.pop_front());
    foreach (history[i]) check_pair(history[i], c);

    // ACT spacing that applies to PREA through each open bank
    if (op == MDC_OP_PREA && prea_tras_check)
      foreach (bank_open[b]) if (bank_open[b] && last_act[b] != null) rule(last_act[b], c, last_act[b].ts.tras, "tRAS");

    // Four-activate window
    if (is_act_like(op) && faw_window.size() >= 4)
      rule(faw_window[faw_window.size()-4], c, faw_window[faw_window.size()-4].ts.tfaw, "tFAW");

    // Set-point swap
    if (swap_pending) begin
      // The swap is in the cycle after the one that first sees clkm_ack low
      // (section 13.3), and tFC counts from the swap.
      longint need = swap_t + longint'(c.ts.tfc + 1) * p;
      if (need > bound_t) begin
        bound_t    = need;
        bound_rule = "tFC";
      end
      if (t < need)
        violation("tFC", $sformatf("%s %0d ps after the clock change, tFC is %0d cycles", where, t - swap_t, c.ts.tfc));
      swap_pending = 1'b0;
    end

    check_state(c);

    // First legal cycle
    if (design_t < bound_t) begin
      design_t    = bound_t;
      design_rule = bound_rule;
    end
    // With no rule past the previous command, the slot of that command binds.
    if (design_rule == "" && last_cmd != null) design_rule = "CA occupancy";
    design_cyc = first_cycle(design_t, c);
    last_first_cyc = design_cyc;
    last_rule      = (design_rule == "") ? "none" : design_rule;
    // A cycle taken by the previous command is not a cycle this one missed.
    if (last_cmd != null && design_cyc <= last_cmd.cyc) design_cyc = last_cmd.cyc + 1;
    if (design_cyc >= cyc) on_first++;
    else if (track_misses) begin
      mdc_dev_miss m = new();
      m.op        = op;
      m.bank      = bank;
      m.cyc       = cyc;
      m.first_cyc = design_cyc;
      m.rule      = (design_rule == "") ? "none" : design_rule;
      misses.push_back(m);
    end
    // State update
    case (op)
      MDC_OP_ACT: begin
        bank_open[bank] = 1'b1;
        bank_row[bank]  = row;
        last_act[bank]  = c;
      end
      MDC_OP_RD, MDC_OP_WR, MDC_OP_MWR: if (ap) bank_open[bank] = 1'b0;
      MDC_OP_PRE: bank_open[bank] = 1'b0;
      MDC_OP_PREA: foreach (bank_open[b]) bank_open[b] = 1'b0;
      MDC_OP_REFAB: begin
        bit near = 1'b0;
        foreach (last_ref_t[b]) near |= near_deadline(b, t);
        foreach (last_ref_t[b]) refreshed(b, t);
        ref_issued += (engine_on ? engine_pb : ref_pb_mode) ? 8 : 1;
        if (!(deadline_pullin && near)) check_pullin(t, where);
      end
      MDC_OP_REFPB: begin
        bit near = near_deadline(int'({1'b0, bank[2:0]}), t) || near_deadline(int'({1'b1, bank[2:0]}), t);
        ref_issued++;
        refreshed(int'(bank), t);
        refreshed(int'({~bank[3], bank[2:0]}), t);
        if (!(deadline_pullin && near)) check_pullin(t, where);
      end
      MDC_OP_MRW: mode_write(mra, mrop, where);
      MDC_OP_MRR: result = mode_read(mra);
      MDC_OP_PDE: power_state = PS_POWER_DOWN;
      MDC_OP_PDX: power_state = PS_ACTIVE;
      MDC_OP_SRE: power_state = PS_SELF_REFRESH;
      MDC_OP_SRX: begin
        power_state = PS_ACTIVE;
        if (ref_check_en) begin
          foreach (last_ref_t[b]) refreshed(b, t);
          debt_reported = 0;
        end
        if (engine_on) srx_trackers(t);
      end
      default: ;
    endcase

    history.push_back(c);
    if (is_act_like(op)) begin
      faw_window.push_back(c);
      if (faw_window.size() > 4) void'(faw_window.pop_front());
    end
    last_cmd = c;
    return result;
  endfunction

  // Cycle of the current clock at or after time need, assuming the period of
  // the current command held since need.
  static function longint first_cycle(longint need, mdc_dev_cmd c);
    longint ahead;
    if (need <= 0) return 0;
    if (need >= c.t) return c.cyc + (need - c.t + c.p - 1) / c.p;
    ahead = (c.t - need) / c.p;
    return c.cyc - ahead;
  endfunction

  // --------------------------------------------------------------------------
  // Reports
  // --------------------------------------------------------------------------
  function void print_misses();
    $display("%s: %0d commands, %0d on their first legal cycle, %0d misses", name, commands, on_first, misses.size());
    foreach (misses[i])
    $display(
        "  miss %-5s bank %2d cycle %0d first legal %0d bound by %s",
        op_name(
            misses[i].op
        ),
        misses[i].bank,
        misses[i].cyc,
        misses[i].first_cyc,
        misses[i].rule
    );
  endfunction

  function void print_status();
    $display("%s: %0d commands, %0d violations, set point %0d, refresh check %s%s", name, commands, violations,
             active_sp, ref_check_en ? "on" : "off: ", ref_check_en ? "" : ref_check_off_reason);
  endfunction

  function void print_counts();
    foreach (fired[r]) $display("%s: rule %s fired %0d times", name, r, fired[r]);
  endfunction

endclass

// ----------------------------------------------------------------------------
// One command as seen on the PHY command slot
// ----------------------------------------------------------------------------
class mdc_dev_cmd;
  bit            [ 4:0] op;
  bit            [ 3:0] bank;
  bit            [15:0] row;
  bit            [ 5:0] col;
  bit                   ap;
  bit            [ 7:0] mra;
  bit            [ 7:0] mrop;
  longint               t;
  longint               p;
  longint               cyc;
  mdc_timing_set        ts;
  longint               horizon;
endclass

// ----------------------------------------------------------------------------
// A command that went out later than its first legal cycle
// ----------------------------------------------------------------------------
class mdc_dev_miss;
  bit [4:0] op;
  bit [3:0] bank;
  longint cyc;
  longint first_cyc;
  string rule;
endclass
