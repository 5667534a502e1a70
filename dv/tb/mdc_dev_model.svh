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

  // Refresh time as the controller counts it. From the PHY acknowledge of a
  // switch until the registered clkm_ack, each cycle counts as one of the
  // old period, whatever period the clock already runs at.
  bit                   tick_held;
  longint               tick_held_period;
  longint               tick_offset;

  // Refresh deadline settings, as programmed in CTRL, REF0, REF1 and REF_RATE
  bit                   ref_check_en;
  string                ref_check_off_reason;
  bit                   ref_pb_mode;
  int unsigned          ref_postpone;
  int                   ref_pullin;
  bit                   deadline_pullin                     = 1'b1;
  int unsigned          mr4_take_cycles                     = 5;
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
  bit           [  7:0] mr4_value_q        [$];
  longint               mr4_arrive_q       [$];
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
    tick_held = 1'b0;
    foreach (bank_open[b]) begin
      bank_open[b]   = 1'b0;
      bank_row[b]    = 0;
      last_act[b]    = null;
      last_ref_t[b]  = 0;
      ref_overdue[b] = 1'b0;
    end
    power_state = PS_ACTIVE;
    mr4_value_q.delete();
    mr4_arrive_q.delete();
    history.delete();
    faw_window.delete();
    last_cmd = null;
  endfunction

  function void set_tset(int sp, mdc_timing_set s);
    tset[sp] = s.copy();
  endfunction

  function void set_active(int unsigned sp);
    if (tset[sp] == null) $fatal(1, "%s: set point %0d has no timing set", name, sp);
    active_sp = sp;
    tick_held = 1'b0;
  endfunction

  // The PHY acknowledge of a switch. The clock keeps the old period at least
  // until the clock-manager handshake starts.
  function void switch_active(int unsigned sp);
    set_active(sp);
    tick_held        = 1'b1;
    tick_held_period = cur_period;
  endfunction

  // clkm_ack as the controller registers it
  function void clock_acked();
    tick_held = 1'b0;
  endfunction

  // Time t on the controller's refresh clock (section 12.1)
  function longint tick_t(longint t);
    return t + tick_offset;
  endfunction

  // Refresh deadlines count from the start time, with every bank refreshed.
  // A pull-in limit below 0 leaves the pull-in check off.
  function void start_refresh_check(longint t, bit pb_mode, int unsigned postpone, int pullin = -1);
    ref_check_en = 1'b1;
    ref_pb_mode  = pb_mode;
    ref_postpone = postpone;
    ref_pullin   = pullin;
    restart_refresh(t);
    $display("%s: refresh deadline check on, %s refresh, postpone %0d, pull-in %0d, limit %0d ps", name,
             pb_mode ? "per-bank" : "all-bank", postpone, pullin, bank_limit_ps());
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
      MDC_OP_RD: v = max2(v, max2(max2(max2(s.tccdl, s.tccds), max2(s.trtw, s.trtp)), s.rwin + 1));
      MDC_OP_WR, MDC_OP_MWR:
      v = max2(v, max2(max2(max2(s.tccdl, s.tccds), max2(s.tccdmw, s.twtp)), max2(s.twtrl, s.twtrs)));
      MDC_OP_PRE, MDC_OP_PREA: v = max2(v, max2(max2(s.trppb, s.trpab), s.tppd));
      MDC_OP_REFAB: v = max2(v, s.trfcab);
      MDC_OP_REFPB: begin
        v = max2(v, max2(max2(s.trfcpb, s.tpbr2pbr), s.tpbr2act));
        if (refpb_faw) v = max2(v, max2(s.trrd, s.tfaw));
      end
      MDC_OP_MRW, MDC_OP_MRR: v = max2(v, max2(max2(s.tmrw, s.tmrd), s.rwin + 1));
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

    // Read windows of the PHY must not overlap
    if ((a.op == MDC_OP_RD || a.op == MDC_OP_MRR) && (b.op == MDC_OP_RD || b.op == MDC_OP_MRR))
      rule(a, b, s.rwin + 1, "read spacing");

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

  // The set's own period is used where known. The active set changes at the
  // PHY acknowledge, some cycles before the clock does, and the product of
  // the new TICK and the old period would misplace deadlines in between.
  function longint tick_ps();
    mdc_timing_set s = tset[active_sp];
    int unsigned   cycles = (s.tick == 0) ? 1 : s.tick;
    return longint'(cycles) * ((s.period_ps != 0) ? longint'(s.period_ps) : cur_period);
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

  // Longest gap a bank may see without refresh
  function longint bank_limit_ps();
    longint refi = interval_ps() * (ref_pb_mode ? 8 : 1);
    if (refi < prev_bank_refi) refi = prev_bank_refi;
    return refi * (longint'(ref_postpone) + 1) + tick_ps();
  endfunction

  function void restart_refresh(longint t);
    foreach (last_ref_t[b]) begin
      last_ref_t[b]  = t;
      ref_overdue[b] = 1'b0;
    end
    ref_due        = 0;
    ref_issued     = 0;
    debt_reported  = 0;
    apply_results(tick_t(t));
    next_due_t     = tick_t(t) + interval_ps();
    prev_bank_refi = 0;
  endfunction

  function void refreshed(int bank, longint t);
    last_ref_t[bank]  = t;
    ref_overdue[bank] = 1'b0;
  endfunction

  // Dues up to one tick ahead of time t, which the block may count already
  // (section 12.1)
  function longint due_early(longint t);
    longint due = ref_due;
    longint step = interval_ps();
    for (longint at = next_due_t; at <= tick_t(t) + tick_ps() && step > 0; at += step) due++;
    return due;
  endfunction

  // A refresh never takes the debt below -PULLIN (section 12.2). The debt is
  // counted with every due the block may already have counted. While an MR4
  // result settles the model may place a due one interval late, so one more
  // refresh is allowed then.
  function void check_pullin(longint t, string where);
    longint debt;
    longint slack;
    if (!ref_check_en || ref_pullin < 0) return;
    debt  = due_early(t) - ref_issued;
    slack = (prev_bank_refi != 0) ? 1 : 0;
    foreach (mr4_value_q[i]) if (mr4_en && code_scale(ref_rate, mr4_value_q[i]) != rate_scale()) slack = 1;
    if (debt < -longint'(ref_pullin) - slack)
      violation("refresh pull-in", $sformatf("%s takes the debt to %0d, pull-in limit %0d", where, debt, ref_pullin));
  endfunction

  // A refresh of banks that have reached their deadline may take the debt
  // past the pull-in limit, in either mode (section 12.2). A bank counts as
  // there within one round of intervals of the limit of section 12.6.
  function bit near_deadline(int bank, longint t);
    longint round = interval_ps() * (ref_pb_mode ? 8 : 1);
    return t - last_ref_t[bank] > bank_limit_ps() - round - tick_ps();
  endfunction

  // Called every cycle. Refreshes fall due one tick late, which is the
  // tolerance the check allows. Dues are placed on the controller's refresh
  // clock, and bank ages in time.
  function void tick(longint t, longint p);
    longint limit;
    longint debt;
    cur_period = p;
    if (tick_held && tick_held_period != 0) tick_offset += tick_held_period - p;
    if (!ref_check_en || power_state == PS_SELF_REFRESH) begin
      apply_results(tick_t(t));
      return;
    end

    while (tick_t(t) >= next_due_t + tick_ps()) begin
      ref_due++;
      if (trace_dues)
        $display("%s: due %0d at %0d ps, %0d issued, code %0d", name, ref_due, next_due_t, ref_issued, mr4_seen[2:0]);
      next_due_t += interval_from(next_due_t);
      if (prev_bank_refi != 0 && t > rate_change_t + 2 * prev_bank_refi * (longint'(ref_postpone) + 1))
        prev_bank_refi = 0;
    end
    debt = ref_due - ref_issued;
    if (debt > longint'(ref_postpone) && debt > debt_reported) begin
      debt_reported = debt;
      violation("refresh debt", $sformatf("%0d refreshes due and not issued, postpone limit %0d", debt, ref_postpone));
    end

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

  // An MR4 result is handed over by the PHY with the time its data reaches
  // the controller.
  function void mr4_result(bit [7:0] value, longint arrive_t);
    mr4_value_q.push_back(value);
    mr4_arrive_q.push_back(tick_t(arrive_t));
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

  // Take up every result whose beat 0 came five cycles or more before time t
  // (section 12.1)
  function void apply_results(longint t);
    while (mr4_arrive_q.size() > 0 && mr4_arrive_q[0] + mr4_take_cycles * cur_period <= t) begin
      void'(mr4_arrive_q.pop_front());
      new_rate(mr4_value_q.pop_front(), t);
    end
  endfunction

  // Length of the interval that starts at the nominal due due_t. The block
  // can count a due up to one tick before its nominal time, so a due within
  // one tick after the point at which a new code takes effect may start
  // either interval, and the longer one is taken. Two cycles more on each
  // side cover the placement of the due within its cycle and a check that
  // starts a cycle away from the block's own start.
  function longint interval_from(longint due_t);
    longint margin = 2 * cur_period;
    longint stale;
    longint fresh;
    apply_results(due_t - tick_ps() - margin);
    stale = interval_ps();
    if (mr4_arrive_q.size() == 0 || mr4_arrive_q[0] + mr4_take_cycles * cur_period > due_t + margin) return stale;
    fresh = scaled_interval_ps((mr4_en) ? code_scale(ref_rate, mr4_value_q[0]) : 4);
    if (fresh != stale)
      $display("%s: refresh due at %0d ps falls within a tick of a new MR4 code, interval %0d ps", name, due_t,
               (fresh > stale) ? fresh : stale);
    return (fresh > stale) ? fresh : stale;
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
        ref_issued += ref_pb_mode ? 8 : 1;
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
        if (ref_check_en) restart_refresh(t);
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
