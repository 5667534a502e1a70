// ============================================================================
// tb_timing.sv : bank timing engine unit testbench
// ============================================================================

module tb_timing;

  import tb_timing_pkg::*;

`include "mdc_defs.vh"
`include "mdc_tset.vh"
`include "mdc_timing.vh"

  // ==========================================================================
  // DUT
  // ==========================================================================

  logic              clk;
  logic              rst_n;
  logic [TSET_W-1:0] tset_active;
  logic              tset_swap;
  logic              cfg_bank16;
  logic              cfg_refpb_faw;
  logic              slot_valid;
  logic [4:0]        slot_op;
  logic [3:0]        slot_bank;
  logic              slot_ap;
  logic [15:0]       slot_cmd;
  wire  [15:0]       slot_bank_hot = 16'd1 << slot_bank;
  wire  [15:0]       tm_act_ok;
  wire  [15:0]       tm_rd_ok;
  wire  [15:0]       tm_wr_ok;
  wire  [15:0]       tm_mwr_ok;
  wire  [15:0]       tm_pre_ok;
  wire  [15:0]       tm_refpb_ok;
  wire               tm_prea_ok;
  wire               tm_refab_ok;
  wire               tm_mrw_ok;
  wire               tm_mrr_ok;
  wire               tm_pde_ok;
  wire               tm_pdx_ok;
  wire               tm_sre_ok;
  wire               tm_srx_ok;
  wire               tm_zqs_ok;
  wire               tm_zql_ok;
  wire               tm_idle;

  mdc_timing u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .tset_active  (tset_active),
      .tset_swap    (tset_swap),
      .cfg_bank16   (cfg_bank16),
      .cfg_refpb_faw(cfg_refpb_faw),
      .slot_valid   (slot_valid),
      .slot_op      (slot_op),
      .slot_bank    (slot_bank),
      .slot_ap      (slot_ap),
      .slot_cmd     (slot_cmd),
      .slot_bank_hot(slot_bank_hot),
      .slot_cmd_group({4{slot_cmd}}),
      .slot_bank_hot_group({4{slot_bank_hot}}),
      .tm_act_ok    (tm_act_ok),
      .tm_rd_ok     (tm_rd_ok),
      .tm_wr_ok     (tm_wr_ok),
      .tm_mwr_ok    (tm_mwr_ok),
      .tm_pre_ok    (tm_pre_ok),
      .tm_refpb_ok  (tm_refpb_ok),
      .tm_prea_ok   (tm_prea_ok),
      .tm_refab_ok  (tm_refab_ok),
      .tm_mrw_ok    (tm_mrw_ok),
      .tm_mrr_ok    (tm_mrr_ok),
      .tm_pde_ok    (tm_pde_ok),
      .tm_pdx_ok    (tm_pdx_ok),
      .tm_sre_ok    (tm_sre_ok),
      .tm_srx_ok    (tm_srx_ok),
      .tm_zqs_ok    (tm_zqs_ok),
      .tm_zql_ok    (tm_zql_ok),
      .tm_idle      (tm_idle)
  );

  // One-hot classes of the slot command, as the scheduler registers them
  always_comb begin
    slot_cmd = '0;
    if (slot_valid) begin
      case (slot_op)
        MDC_OP_ACT:   slot_cmd[SC_ACT] = 1'b1;
        MDC_OP_RD:    {slot_cmd[SC_RD], slot_cmd[SC_RDA]} = {1'b1, slot_ap};
        MDC_OP_WR,
        MDC_OP_MWR:   {slot_cmd[SC_WR], slot_cmd[SC_WRA]} = {1'b1, slot_ap};
        MDC_OP_PRE:   slot_cmd[SC_PRE] = 1'b1;
        MDC_OP_PREA:  slot_cmd[SC_PREA] = 1'b1;
        MDC_OP_REFAB: slot_cmd[SC_REFAB] = 1'b1;
        MDC_OP_REFPB: slot_cmd[SC_REFPB] = 1'b1;
        MDC_OP_MRW,
        MDC_OP_MRR:   slot_cmd[SC_MR] = 1'b1;
        MDC_OP_PDE:   slot_cmd[SC_PDE] = 1'b1;
        MDC_OP_PDX:   slot_cmd[SC_PDX] = 1'b1;
        MDC_OP_SRE:   slot_cmd[SC_SRE] = 1'b1;
        MDC_OP_SRX:   slot_cmd[SC_SRX] = 1'b1;
        MDC_OP_ZQS:   slot_cmd[SC_ZQS] = 1'b1;
        MDC_OP_ZQL:   slot_cmd[SC_ZQL] = 1'b1;
        default:      ;
      endcase
    end
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Testbench state
  // ==========================================================================

  timing_model model;
  longint      skip_until;
  int          errors;
  int          seed;
  int          cur_value [NUM_FIELDS];

  // ==========================================================================
  // Output comparison
  // ==========================================================================

  function automatic bit dut_ok(int op, int bank);
    case (5'(op))
      MDC_OP_ACT:   return tm_act_ok[bank];
      MDC_OP_RD:    return tm_rd_ok[bank];
      MDC_OP_WR:    return tm_wr_ok[bank];
      MDC_OP_MWR:   return tm_mwr_ok[bank];
      MDC_OP_PRE:   return tm_pre_ok[bank];
      MDC_OP_REFPB: return tm_refpb_ok[bank];
      MDC_OP_PREA:  return tm_prea_ok;
      MDC_OP_REFAB: return tm_refab_ok;
      MDC_OP_MRW:   return tm_mrw_ok;
      MDC_OP_MRR:   return tm_mrr_ok;
      MDC_OP_PDE:   return tm_pde_ok;
      MDC_OP_PDX:   return tm_pdx_ok;
      MDC_OP_SRE:   return tm_sre_ok;
      MDC_OP_SRX:   return tm_srx_ok;
      MDC_OP_ZQS:   return tm_zqs_ok;
      MDC_OP_ZQL:   return tm_zql_ok;
      default:      return 1'b0;
    endcase
  endfunction

  function automatic string op_name(int op);
    case (5'(op))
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
      default:      return "NOP";
    endcase
  endfunction

  task automatic compare_outputs();
    if (model.cycle < skip_until) return;
    for (int op = 1; op < NUM_OPS; op++) begin
      int banks = is_bank_op(op) ? 16 : 1;
      for (int b = 0; b < banks; b++) begin
        bit expect_ok = model.legal_next(op, b);
        bit got_ok = dut_ok(op, b);
        if (expect_ok != got_ok) begin
          errors++;
          $display("ERROR cycle %0d: tm_%s_ok bank %0d is %0d, rules give %0d (%s, earliest %0d)",
                   model.cycle, op_name(op), b, got_ok, expect_ok, got_ok ? "early" : "late",
                   model.need[op][b]);
          if (errors > 20) $fatal(1, "too many mismatches");
        end
      end
    end
    if (tm_idle != (model.model_idle && !slot_valid)) begin
      errors++;
      $display("ERROR cycle %0d: tm_idle is %0d, rules give %0d", model.cycle, tm_idle,
               model.model_idle && !slot_valid);
    end
  endtask

  // ==========================================================================
  // Cycle step
  // ==========================================================================

  // Drive one slot cycle, then compare every output with the rules
  task automatic step(bit valid, int op, int bank, bit ap);
    @(posedge clk);
    slot_valid <= valid;
    slot_op    <= valid ? op[4:0] : 5'($urandom_range(0, 31));
    slot_bank  <= valid ? bank[3:0] : 4'($urandom);
    slot_ap    <= valid ? ap : 1'($urandom);
    tset_swap  <= 1'b0;
    model.cycle++;
    if (model.cycle > WATCHDOG) $fatal(1, "watchdog: %0d cycles", model.cycle);
    if (valid) begin
      if (!legal_next_prev(op, bank)) $fatal(1, "stimulus issued an illegal %s", op_name(op));
      model.record(op, bank, ap);
    end
    model.refresh_need();
    @(negedge clk);
    compare_outputs();
  endtask

  // The table in need[] still holds the previous cycle's view here
  function automatic bit legal_next_prev(int op, int bank);
    return model.state_allows(op) && (model.cycle >= model.need[op][bank]);
  endfunction

  task automatic idle_cycles(int count);
    repeat (count) step(1'b0, 0, 0, 1'b0);
  endtask

  // ==========================================================================
  // Timing sets
  // ==========================================================================

  function automatic logic [TSET_W-1:0] pack_set(int values[NUM_FIELDS]);
    logic [TSET_W-1:0] bus = '0;
    // Unrelated words and fields carry noise
    for (int w = 10; w < 16; w++) begin
      if (w != TS_CA_WORD) bus[32*w+:32] = $urandom;
    end
    for (int f = 0; f < NUM_FIELDS; f++) begin
      for (int i = 0; i < FIELD_WIDTH[f]; i++) bus[FIELD_LSB[f]+i] = 1'((values[f] >> i) & 1);
    end
    return bus;
  endfunction

  // Swap to a new set, followed by the guaranteed empty slot cycles
  task automatic swap_set(int values[NUM_FIELDS], bit bank16, bit faw);
    @(posedge clk);
    tset_active   <= pack_set(values);
    tset_swap     <= 1'b1;
    cfg_bank16    <= bank16;
    cfg_refpb_faw <= faw;
    slot_valid    <= 1'b0;
    model.cycle++;
    model.new_epoch(values, bank16, faw);
    cur_value = values;
    model.refresh_need();
    skip_until = model.cycle + 4;
    @(negedge clk);
    idle_cycles(4);
  endtask

  function automatic void small_set(output int values[NUM_FIELDS]);
    for (int f = 0; f < NUM_FIELDS; f++) values[f] = $urandom_range(0, 3);
  endfunction

  function automatic void typical_set(output int values[NUM_FIELDS]);
    for (int f = 0; f < NUM_FIELDS; f++) begin
      if (FIELD_WIDTH[f] == 2) values[f] = $urandom_range(0, 3);
      else if (FIELD_WIDTH[f] == 12) values[f] = $urandom_range(0, 80);
      else if (FIELD_WIDTH[f] == 4) values[f] = $urandom_range(0, 6);
      else values[f] = $urandom_range(0, 24);
    end
    values[F_CAACT] = 2;
  endfunction

  function automatic void wide_set(output int values[NUM_FIELDS]);
    for (int f = 0; f < NUM_FIELDS; f++) begin
      if (FIELD_WIDTH[f] == 12) values[f] = $urandom_range(0, 600);
      else values[f] = $urandom_range(0, field_max(f));
    end
  endfunction

  function automatic void ones_set(output int values[NUM_FIELDS]);
    for (int f = 0; f < NUM_FIELDS; f++) values[f] = field_max(f);
  endfunction

  // Every spacing of one cycle, so a directed rule is the only binding one
  function automatic void quiet_set(output int values[NUM_FIELDS]);
    for (int f = 0; f < NUM_FIELDS; f++) values[f] = 1;
  endfunction

  // ==========================================================================
  // Directed patterns
  // ==========================================================================

  task automatic wait_idle();
    int guard = 0;
    while (!(model.model_idle && tm_idle)) begin
      idle_cycles(1);
      guard++;
      if (guard > 10000) $fatal(1, "engine never went idle");
    end
  endtask

  // Issue a command on the first cycle the engine allows it
  task automatic issue_first(int op, int bank, bit ap, output longint at);
    int guard = 0;
    while (!dut_ok(op, bank)) begin
      idle_cycles(1);
      guard++;
      if (guard > 10000) $fatal(1, "%s never became legal", op_name(op));
    end
    step(1'b1, op, bank, ap);
    at = model.cycle;
  endtask

  // One rule: A then B, B must issue exactly at A + spacing
  task automatic directed_pair(directed_rule_t rule);
    int values[NUM_FIELDS];
    longint a_at;
    longint b_at;
    longint lead_at;
    quiet_set(values);
    values[rule.field] = rule.spacing;
    wait_idle();
    swap_set(values, rule.bank16, rule.faw);
    if (rule.a_op == MDC_OP_PDX) issue_first(MDC_OP_PDE, 0, 1'b0, lead_at);
    if (rule.a_op == MDC_OP_SRX) issue_first(MDC_OP_SRE, 0, 1'b0, lead_at);
    issue_first(rule.a_op, rule.a_bank, rule.a_ap, a_at);
    issue_first(rule.b_op, rule.b_bank, 1'b0, b_at);
    if (b_at - a_at != rule.spacing) begin
      $fatal(1, "directed %s: %s after %s at +%0d, expected +%0d", rule.name,
             op_name(rule.b_op), op_name(rule.a_op), b_at - a_at, rule.spacing);
    end
    $display("directed %-24s +%0d ok", rule.name, rule.spacing);
    wait_idle();
    if (model.in_pd) step(1'b1, MDC_OP_PDX, 0, 1'b0);
    if (model.in_sr) step(1'b1, MDC_OP_SRX, 0, 1'b0);
    wait_idle();
  endtask

  task automatic directed_all();
    directed_rule_t plan[$];
    int values[NUM_FIELDS];
    longint at[5];

    // Column to column
    plan.push_back('{"RD-RD same group", F_TCCDL, 7, 0, 0, MDC_OP_RD, 1, 0, MDC_OP_RD, 2});
    plan.push_back('{"RD-RD other group", F_TCCDS, 5, 0, 0, MDC_OP_RD, 1, 0, MDC_OP_RD, 6});
    plan.push_back('{"RD-RD bank16", F_TCCDS, 5, 1, 0, MDC_OP_RD, 1, 0, MDC_OP_RD, 2});
    plan.push_back('{"WR-WR same group", F_TCCDL, 6, 0, 0, MDC_OP_WR, 9, 0, MDC_OP_WR, 10});
    plan.push_back('{"WR-MWR other group", F_TCCDS, 4, 0, 0, MDC_OP_WR, 9, 0, MDC_OP_MWR, 0});
    plan.push_back('{"RD-WR", F_TRTW, 9, 0, 0, MDC_OP_RD, 3, 0, MDC_OP_WR, 12});
    plan.push_back('{"WR-RD same group", F_TWTRL, 11, 0, 0, MDC_OP_WR, 4, 0, MDC_OP_RD, 5});
    plan.push_back('{"WR-RD other group", F_TWTRS, 8, 0, 0, MDC_OP_WR, 4, 0, MDC_OP_RD, 13});
    plan.push_back('{"WR-MWR same bank", F_TCCDMW, 13, 0, 0, MDC_OP_WR, 7, 0, MDC_OP_MWR, 7});

    // Row commands
    plan.push_back('{"ACT-ACT same bank", F_TRC, 17, 0, 0, MDC_OP_ACT, 2, 0, MDC_OP_ACT, 2});
    plan.push_back('{"ACT-ACT other bank", F_TRRD, 4, 0, 0, MDC_OP_ACT, 2, 0, MDC_OP_ACT, 3});
    plan.push_back('{"ACT-RD", F_TRCD, 6, 0, 0, MDC_OP_ACT, 8, 0, MDC_OP_RD, 8});
    plan.push_back('{"ACT-PRE", F_TRAS, 14, 0, 0, MDC_OP_ACT, 8, 0, MDC_OP_PRE, 8});
    plan.push_back('{"PRE-ACT", F_TRPPB, 6, 0, 0, MDC_OP_PRE, 11, 0, MDC_OP_ACT, 11});
    plan.push_back('{"PREA-ACT", F_TRPAB, 7, 0, 0, MDC_OP_PREA, 0, 0, MDC_OP_ACT, 14});
    plan.push_back('{"PRE-PRE", F_TPPD, 3, 0, 0, MDC_OP_PRE, 1, 0, MDC_OP_PRE, 2});
    plan.push_back('{"RD-PRE", F_TRTP, 5, 0, 0, MDC_OP_RD, 15, 0, MDC_OP_PRE, 15});
    plan.push_back('{"WR-PRE", F_TWTP, 12, 0, 0, MDC_OP_WR, 15, 0, MDC_OP_PRE, 15});
    plan.push_back('{"ACT-PREA", F_TRAS, 10, 0, 0, MDC_OP_ACT, 6, 0, MDC_OP_PREA, 0});

    // Auto-precharge
    plan.push_back('{"RDA-ACT", F_TRDAACT, 9, 0, 0, MDC_OP_RD, 5, 1, MDC_OP_ACT, 5});
    plan.push_back('{"WRA-ACT", F_TWRAACT, 15, 0, 0, MDC_OP_WR, 5, 1, MDC_OP_ACT, 5});
    plan.push_back('{"RDA-PRE", F_TRDAACT, 9, 0, 0, MDC_OP_RD, 5, 1, MDC_OP_PRE, 5});
    plan.push_back('{"WRA-REFAB", F_TWRAACT, 8, 0, 0, MDC_OP_MWR, 2, 1, MDC_OP_REFAB, 0});

    // Refresh
    plan.push_back('{"REFAB-ACT", F_TRFCAB, 40, 0, 0, MDC_OP_REFAB, 0, 0, MDC_OP_ACT, 1});
    plan.push_back('{"PRE-REFAB", F_TRPPB, 5, 0, 0, MDC_OP_PRE, 3, 0, MDC_OP_REFAB, 0});
    plan.push_back('{"REFPB-ACT pair", F_TRFCPB, 30, 0, 0, MDC_OP_REFPB, 2, 0, MDC_OP_ACT, 10});
    plan.push_back('{"REFPB-ACT other", F_TPBR2ACT, 7, 0, 0, MDC_OP_REFPB, 2, 0, MDC_OP_ACT, 3});
    plan.push_back('{"REFPB-REFPB", F_TPBR2PBR, 9, 0, 0, MDC_OP_REFPB, 2, 0, MDC_OP_REFPB, 4});
    plan.push_back('{"PRE-REFPB pair", F_TRPPB, 6, 0, 0, MDC_OP_PRE, 12, 0, MDC_OP_REFPB, 4});
    plan.push_back('{"REFPB-REFAB", F_TRFCPB, 25, 0, 0, MDC_OP_REFPB, 0, 0, MDC_OP_REFAB, 0});
    plan.push_back('{"REFPB-ACT faw tRRD", F_TRRD, 5, 0, 1, MDC_OP_REFPB, 1, 0, MDC_OP_ACT, 4});
    plan.push_back('{"ACT-REFPB faw tRRD", F_TRRD, 5, 0, 1, MDC_OP_ACT, 4, 0, MDC_OP_REFPB, 1});

    // Mode registers, power states and calibration
    plan.push_back('{"MRW-MRR", F_TMRW, 10, 0, 0, MDC_OP_MRW, 0, 0, MDC_OP_MRR, 0});
    plan.push_back('{"MRW-ACT", F_TMRD, 12, 0, 0, MDC_OP_MRW, 0, 0, MDC_OP_ACT, 0});
    plan.push_back('{"PDE-PDX", F_TCKE, 6, 0, 0, MDC_OP_PDE, 0, 0, MDC_OP_PDX, 0});
    plan.push_back('{"PDX-ACT", F_TXP, 8, 0, 0, MDC_OP_PDX, 0, 0, MDC_OP_ACT, 0});
    plan.push_back('{"SRE-SRX", F_TSR, 20, 0, 0, MDC_OP_SRE, 0, 0, MDC_OP_SRX, 0});
    plan.push_back('{"SRX-ACT", F_TXSR, 50, 0, 0, MDC_OP_SRX, 0, 0, MDC_OP_ACT, 0});
    plan.push_back('{"PREA-SRE", F_TRPAB, 9, 0, 0, MDC_OP_PREA, 0, 0, MDC_OP_SRE, 0});
    plan.push_back('{"ZQS-ZQL", F_TZQCAL, 30, 0, 0, MDC_OP_ZQS, 0, 0, MDC_OP_ZQL, 0});
    plan.push_back('{"ZQL-ACT", F_TZQLAT, 11, 0, 0, MDC_OP_ZQL, 0, 0, MDC_OP_ACT, 0});
    plan.push_back('{"CA occupancy ACT", F_CAACT, 2, 0, 0, MDC_OP_ACT, 0, 0, MDC_OP_RD, 9});
    plan.push_back('{"CA occupancy MR", F_CAMR, 3, 0, 0, MDC_OP_MRR, 0, 0, MDC_OP_PRE, 9});
    plan.push_back('{"PRE-MRW", F_TRPPB, 9, 0, 0, MDC_OP_PRE, 5, 0, MDC_OP_MRW, 0});
    plan.push_back('{"PREA-MRW", F_TRPAB, 8, 0, 0, MDC_OP_PREA, 0, 0, MDC_OP_MRW, 0});

    foreach (plan[i]) directed_pair(plan[i]);

    // Four activates in a window, then a fifth waits for the first
    for (int faw = 0; faw < 2; faw++) begin
      quiet_set(values);
      values[F_TFAW] = 20;
      wait_idle();
      swap_set(values, 1'b0, 1'(faw));
      issue_first(MDC_OP_ACT, 0, 1'b0, at[0]);
      issue_first(MDC_OP_ACT, 1, 1'b0, at[1]);
      issue_first(faw ? MDC_OP_REFPB : MDC_OP_ACT, 2, 1'b0, at[2]);
      issue_first(MDC_OP_ACT, 3, 1'b0, at[3]);
      issue_first(MDC_OP_ACT, 4, 1'b0, at[4]);
      if (at[4] - at[0] != 20) $fatal(1, "directed tFAW: fifth ACT at +%0d", at[4] - at[0]);
      $display("directed %-24s +%0d ok", faw ? "four-activate with REFPB" : "four-activate window",
               20);
      wait_idle();
    end
  endtask

  // Any two of RD and MRR at least max(RWIN+1, 2) cycles apart
  task automatic directed_read_spacing();
    int values[NUM_FIELDS];
    int rwin_list[4] = '{0, 1, 2, 5};
    int first_op[4] = '{MDC_OP_RD, MDC_OP_MRR, MDC_OP_RD, MDC_OP_MRR};
    int second_op[4] = '{MDC_OP_MRR, MDC_OP_RD, MDC_OP_RD, MDC_OP_MRR};
    longint a_at;
    longint b_at;
    foreach (rwin_list[w]) begin
      for (int pair = 0; pair < 4; pair++) begin
        int expect_gap = (rwin_list[w] + 1 > 2) ? rwin_list[w] + 1 : 2;
        quiet_set(values);
        values[F_RWIN] = rwin_list[w];
        wait_idle();
        swap_set(values, 1'b0, 1'b0);
        issue_first(first_op[pair], 1, 1'b0, a_at);
        issue_first(second_op[pair], 6, 1'b0, b_at);
        if (b_at - a_at != expect_gap) begin
          $fatal(1, "directed read spacing RWIN %0d: %s after %s at +%0d, expected +%0d",
                 rwin_list[w], op_name(second_op[pair]), op_name(first_op[pair]), b_at - a_at,
                 expect_gap);
        end
        $display("directed %-24s +%0d ok", $sformatf("%s-%s RWIN %0d", op_name(first_op[pair]),
                 op_name(second_op[pair]), rwin_list[w]), expect_gap);
        wait_idle();
      end
    end
  endtask

  // A PRE just before the PREA, with tRPpb above tRPab, holds the MRW
  task automatic directed_pre_prea_mrw();
    int values[NUM_FIELDS];
    longint pre_at;
    longint prea_at;
    longint mrw_at;
    quiet_set(values);
    values[F_TRPPB] = 12;
    values[F_TRPAB] = 3;
    wait_idle();
    swap_set(values, 1'b0, 1'b0);
    issue_first(MDC_OP_PRE, 0, 1'b0, pre_at);
    issue_first(MDC_OP_PREA, 0, 1'b0, prea_at);
    issue_first(MDC_OP_MRW, 0, 1'b0, mrw_at);
    if (prea_at - pre_at != 1 || mrw_at - pre_at != 12) begin
      $fatal(1, "directed PRE, PREA, MRW: PREA at +%0d and MRW at +%0d after the PRE, expected +1 and +12",
             prea_at - pre_at, mrw_at - pre_at);
    end
    $display("directed %-24s +%0d ok", "PRE-PREA-MRW", 12);
    wait_idle();
  endtask

  // ==========================================================================
  // Random streams
  // ==========================================================================

  task automatic random_segment(int cycles, int idle_percent);
    int cand_op[$];
    int cand_bank[$];
    int cand_weight[$];
    int total;
    for (int n = 0; n < cycles; n++) begin
      cand_op.delete();
      cand_bank.delete();
      cand_weight.delete();
      total = 0;
      for (int op = 1; op < NUM_OPS; op++) begin
        int banks = is_bank_op(op) ? 16 : 1;
        for (int b = 0; b < banks; b++) begin
          int w;
          if (!model.legal_next(op, b)) continue;
          case (5'(op))
            MDC_OP_ACT:   w = model.bank_open[b] ? 1 : 12;
            MDC_OP_RD:    w = model.bank_open[b] ? 10 : 1;
            MDC_OP_WR:    w = model.bank_open[b] ? 6 : 1;
            MDC_OP_MWR:   w = model.bank_open[b] ? 3 : 1;
            MDC_OP_PRE:   w = model.bank_open[b] ? 4 : 1;
            MDC_OP_REFPB: w = 2;
            MDC_OP_PREA:  w = 2;
            MDC_OP_REFAB: w = 1;
            MDC_OP_PDX:   w = 40;
            MDC_OP_SRX:   w = 40;
            MDC_OP_SRE:   w = 1;
            default:      w = 2;
          endcase
          cand_op.push_back(op);
          cand_bank.push_back(b);
          cand_weight.push_back(w);
          total += w;
        end
      end
      if (total == 0 || $urandom_range(0, 99) < idle_percent) begin
        idle_cycles(1);
      end else begin
        int pick = $urandom_range(0, total - 1);
        int i = 0;
        while (pick >= cand_weight[i]) begin
          pick -= cand_weight[i];
          i++;
        end
        step(1'b1, cand_op[i], is_bank_op(cand_op[i]) ? cand_bank[i] : $urandom_range(0, 15),
             ($urandom_range(0, 3) == 0));
      end
    end
  endtask

  // ==========================================================================
  // Main sequence
  // ==========================================================================

  initial begin
    int values[NUM_FIELDS];

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // Reset with a random set already applied
    model = new();
    typical_set(values);
    model.set_value[0]  = values;
    model.set_value[1]  = values;
    model.set_bank16[0] = 1'b0;
    model.set_bank16[1] = 1'b0;
    model.set_faw[0]    = 1'b0;
    model.set_faw[1]    = 1'b0;
    cur_value           = values;
    tset_active   = pack_set(values);
    tset_swap     = 1'b0;
    cfg_bank16    = 1'b0;
    cfg_refpb_faw = 1'b0;
    slot_valid    = 1'b0;
    slot_op       = '0;
    slot_bank     = '0;
    slot_ap       = 1'b0;
    rst_n         = 1'b0;
    skip_until    = 2;
    model.refresh_need();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    @(negedge clk);

    // Random stream on the reset set
    random_segment(3000, 20);

    directed_all();
    directed_read_spacing();
    directed_pre_prea_mrw();

    // Random sets, both organizations, swaps in mid-run
    for (int segment = 0; segment < 10; segment++) begin
      automatic int kind = segment % 5;
      case (kind)
        0: typical_set(values);
        1: small_set(values);
        2: typical_set(values);
        3: wide_set(values);
        default: ones_set(values);
      endcase
      swap_set(values, 1'($urandom_range(0, 1)), 1'($urandom_range(0, 1)));
      random_segment(kind == 4 ? 9000 : 5000, (kind == 1) ? 40 : 15);
    end

    if (errors != 0) $fatal(1, "%0d output mismatches", errors);
    $display("commands issued: ACT %0d RD %0d WR %0d MWR %0d PRE %0d PREA %0d REFAB %0d REFPB %0d",
             model.issued[MDC_OP_ACT], model.issued[MDC_OP_RD], model.issued[MDC_OP_WR], model.issued[MDC_OP_MWR],
             model.issued[MDC_OP_PRE], model.issued[MDC_OP_PREA], model.issued[MDC_OP_REFAB],
             model.issued[MDC_OP_REFPB]);
    $display("commands issued: MRW %0d MRR %0d PDE %0d PDX %0d SRE %0d SRX %0d ZQS %0d ZQL %0d",
             model.issued[MDC_OP_MRW], model.issued[MDC_OP_MRR], model.issued[MDC_OP_PDE], model.issued[MDC_OP_PDX],
             model.issued[MDC_OP_SRE], model.issued[MDC_OP_SRX], model.issued[MDC_OP_ZQS], model.issued[MDC_OP_ZQL]);
    $display("PASS tb_timing seed %0d, %0d cycles, every output compared every cycle", seed,
             model.cycle);
    $finish;
  end

endmodule
