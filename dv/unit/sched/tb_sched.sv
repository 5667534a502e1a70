// ============================================================================
// tb_sched.sv : transaction queue and scheduler unit testbench
// ============================================================================

module tb_sched;

  `include "mdc_defs.vh"
  `include "mdc_regmap.vh"

  localparam int DEPTH = 48;
  localparam int NREQ = 4;
  localparam longint NEVER = -1000000;
  localparam int WATCHDOG = 400000;

  // ==========================================================================
  // Clock, reset and cycle count
  // ==========================================================================

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cyc = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG) $fatal(1, "watchdog: run passed %0d cycles", WATCHDOG);
  end

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic [31:0] cfg_ctrl;
  logic [31:0] cfg_txq;
  logic [31:0] cfg_sched0;
  logic [31:0] cfg_sched1;
  logic init_done;
  logic sched_hold;
  logic pif_rd_block;
  logic pwr_entry_drop;
  logic urgent_active;

  logic ins_valid;
  logic ins_write;
  logic [1:0] ins_port;
  logic [6:0] ins_bslot;
  logic [3:0] ins_bank;
  logic [15:0] ins_row;
  logic [5:0] ins_col;
  logic ins_masked;
  wire txq_acc_rd;
  wire txq_acc_urg;
  wire txq_acc_wr;

  wire slot_valid;
  wire [4:0] slot_op;
  wire [3:0] slot_bank;
  wire [15:0] slot_row;
  wire [5:0] slot_col;
  wire slot_ap;
  wire [7:0] slot_mra;
  wire [7:0] slot_mrop;
  wire [5:0] slot_qidx;
  wire [1:0] slot_port;
  wire [6:0] slot_bslot;
  wire slot_maint;
  wire [1:0] slot_mreq;

  logic [15:0] tm_act_ok;
  logic [15:0] tm_rd_ok;
  logic [15:0] tm_wr_ok;
  logic [15:0] tm_mwr_ok;
  logic [15:0] tm_pre_ok;
  logic [15:0] tm_refpb_ok;
  logic tm_prea_ok;
  logic tm_refab_ok;
  logic tm_mrw_ok;
  logic tm_mrr_ok;
  logic tm_pde_ok;
  logic tm_pdx_ok;
  logic tm_sre_ok;
  logic tm_srx_ok;
  logic tm_zqs_ok;
  logic tm_zql_ok;

  logic [3:0] mreq_valid;
  logic [19:0] mreq_op;
  logic [15:0] mreq_bank;
  logic [31:0] mreq_mra;
  logic [31:0] mreq_mrop;
  logic [3:0] mreq_force;
  logic [63:0] mreq_banks;
  wire [3:0] mreq_grant;

  wire pick_valid;
  wire [4:0] pick_op;
  wire [3:0] pick_bank;
  wire pick_ap;
  wire pick_maint;

  // Pick fields that stay inside the scheduler
  wire [5:0] pick_qidx = u_sched.pick_qidx;
  wire [7:0] pick_mra = u_sched.pick_mra;
  wire [7:0] pick_mrop = u_sched.pick_mrop;
  wire [1:0] pick_mreq = u_sched.pick_mreq;

  wire [DEPTH-1:0] txq_ready;
  wire [DEPTH-1:0] txq_write;
  wire [DEPTH-1:0] txq_masked;
  wire [DEPTH-1:0] txq_hit;
  wire [DEPTH-1:0] txq_bopen;
  wire [DEPTH-1:0] txq_depblk;
  wire [DEPTH-1:0] txq_rd_eff;
  wire [DEPTH-1:0] txq_wr_eff;
  wire [DEPTH-1:0] txq_starve_eff;
  wire [DEPTH-1:0] txq_urg_eff;
  wire [DEPTH-1:0] txq_mate;
  wire [DEPTH*4-1:0] txq_bank;
  wire [DEPTH*16-1:0] txq_row;
  wire [DEPTH*6-1:0] txq_col;
  wire [DEPTH*2-1:0] txq_port;
  wire [DEPTH*7-1:0] txq_bslot;
  wire [DEPTH*16-1:0] txq_age;
  wire [DEPTH*DEPTH-1:0] txq_older;
  wire [6:0] txq_wcount;
  wire txq_wr_starved;
  wire txq_urg_wait;
  wire txq_empty;
  wire [6:0] txq_count;
  wire [15:0] sched_bank_open;
  wire [255:0] sched_bank_row;
  wire sched_dir_write;
  wire sched_turn;

  // The slot reads these from the queue entry of the pick
  wire [15:0] pick_row = txq_row[pick_qidx*16+:16];
  wire [5:0] pick_col = txq_col[pick_qidx*6+:6];
  wire [1:0] pick_port = txq_port[pick_qidx*2+:2];
  wire [6:0] pick_bslot = txq_bslot[pick_qidx*7+:7];

  mdc_txq u_txq (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_txq        (cfg_txq),
      .urgent_active  (urgent_active),
      .ins_valid      (ins_valid),
      .ins_write      (ins_write),
      .ins_port       (ins_port),
      .ins_bslot      (ins_bslot),
      .ins_bank       (ins_bank),
      .ins_row        (ins_row),
      .ins_col        (ins_col),
      .ins_masked     (ins_masked),
      .txq_acc_rd     (txq_acc_rd),
      .txq_acc_urg    (txq_acc_urg),
      .txq_acc_wr     (txq_acc_wr),
      .slot_valid     (slot_valid),
      .slot_op        (slot_op),
      .slot_bank      (slot_bank),
      .slot_row       (slot_row),
      .slot_ap        (slot_ap),
      .slot_qidx      (slot_qidx),
      .slot_maint     (slot_maint),
      .sched_bank_open(sched_bank_open),
      .sched_bank_row (sched_bank_row),
      .txq_ready      (txq_ready),
      .txq_write      (txq_write),
      .txq_masked     (txq_masked),
      .txq_hit        (txq_hit),
      .txq_bopen      (txq_bopen),
      .txq_depblk     (txq_depblk),
      .txq_rd_eff     (txq_rd_eff),
      .txq_wr_eff     (txq_wr_eff),
      .txq_starve_eff (txq_starve_eff),
      .txq_urg_eff    (txq_urg_eff),
      .txq_mate       (txq_mate),
      .txq_bank       (txq_bank),
      .txq_row        (txq_row),
      .txq_col        (txq_col),
      .txq_port       (txq_port),
      .txq_bslot      (txq_bslot),
      .txq_age        (txq_age),
      .txq_older      (txq_older),
      .txq_wcount     (txq_wcount),
      .txq_wr_starved (txq_wr_starved),
      .txq_urg_wait   (txq_urg_wait),
      .txq_empty      (txq_empty),
      .txq_count      (txq_count)
  );

  mdc_sched u_sched (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_ctrl       (cfg_ctrl),
      .cfg_sched0     (cfg_sched0),
      .cfg_sched1     (cfg_sched1),
      .tset_swap      (1'b0),
      .init_done      (init_done),
      .sched_hold     (sched_hold),
      .pif_rd_block   (pif_rd_block),
      .pwr_entry_drop (pwr_entry_drop),
      .txq_ready      (txq_ready),
      .txq_write      (txq_write),
      .txq_masked     (txq_masked),
      .txq_hit        (txq_hit),
      .txq_bopen      (txq_bopen),
      .txq_depblk     (txq_depblk),
      .txq_rd_eff     (txq_rd_eff),
      .txq_wr_eff     (txq_wr_eff),
      .txq_starve_eff (txq_starve_eff),
      .txq_urg_eff    (txq_urg_eff),
      .txq_mate       (txq_mate),
      .txq_bank       (txq_bank),
      .txq_row        (txq_row),
      .txq_col        (txq_col),
      .txq_port       (txq_port),
      .txq_bslot      (txq_bslot),
      .txq_age        (txq_age),
      .txq_older      (txq_older),
      .txq_wcount     (txq_wcount),
      .txq_wr_starved (txq_wr_starved),
      .txq_urg_wait   (txq_urg_wait),
      .tm_act_ok      (tm_act_ok),
      .tm_rd_ok       (tm_rd_ok),
      .tm_wr_ok       (tm_wr_ok),
      .tm_mwr_ok      (tm_mwr_ok),
      .tm_pre_ok      (tm_pre_ok),
      .tm_refpb_ok    (tm_refpb_ok),
      .tm_prea_ok     (tm_prea_ok),
      .tm_refab_ok    (tm_refab_ok),
      .tm_mrw_ok      (tm_mrw_ok),
      .tm_mrr_ok      (tm_mrr_ok),
      .tm_pde_ok      (tm_pde_ok),
      .tm_pdx_ok      (tm_pdx_ok),
      .tm_sre_ok      (tm_sre_ok),
      .tm_srx_ok      (tm_srx_ok),
      .tm_zqs_ok      (tm_zqs_ok),
      .tm_zql_ok      (tm_zql_ok),
      .mreq_valid     (mreq_valid),
      .mreq_op        (mreq_op),
      .mreq_bank      (mreq_bank),
      .mreq_mra       (mreq_mra),
      .mreq_mrop      (mreq_mrop),
      .mreq_force     (mreq_force),
      .mreq_banks     (mreq_banks),
      .mreq_grant     (mreq_grant),
      .pick_valid     (pick_valid),
      .pick_op        (pick_op),
      .pick_bank      (pick_bank),
      .pick_ap        (pick_ap),
      .pick_maint     (pick_maint),
      .slot_valid     (slot_valid),
      .slot_op        (slot_op),
      .slot_bank      (slot_bank),
      .slot_row       (slot_row),
      .slot_col       (slot_col),
      .slot_ap        (slot_ap),
      .slot_mra       (slot_mra),
      .slot_mrop      (slot_mrop),
      .slot_qidx      (slot_qidx),
      .slot_port      (slot_port),
      .slot_bslot     (slot_bslot),
      .slot_maint     (slot_maint),
      .slot_mreq      (slot_mreq),
      .sched_bank_open(sched_bank_open),
      .sched_bank_row (sched_bank_row),
      .sched_dir_write(sched_dir_write),
      .sched_turn     (sched_turn)
  );

  // ==========================================================================
  // Timing set
  // ==========================================================================

  int t_rcd, t_ras, t_rc, t_rppb, t_rpab, t_rrd, t_faw, t_ppd;
  int t_ccdl, t_ccds, t_ccdmw, t_rtw, t_wtrl, t_wtrs, t_rtp, t_wtp;
  int t_rdaact, t_wraact, t_mrw, t_mrd, t_rfcab, t_rfcpb, t_pbr2pbr, t_pbr2act;
  int t_xp, t_cke, t_sr, t_xsr, t_zqcal, t_zqlat;
  int ca_act, ca_col, ca_pre, ca_ref, ca_mr, ca_oth;
  bit bank16;
  bit refpb_faw;

  function automatic int rnd(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic int imax(int a, int b);
    return (a > b) ? a : b;
  endfunction

  // Values resemble the top set point, scaled down to keep runs short
  task automatic timing_random();
    t_rcd = rnd(2, 10);
    t_rppb = rnd(2, 10);
    t_rpab = t_rppb + rnd(0, 3);
    t_ras = rnd(4, 20);
    t_rc = t_ras + t_rppb + rnd(0, 2);
    t_rrd = rnd(1, 5);
    t_faw = rnd(4, 20);
    t_ppd = rnd(0, 3);
    t_ccds = rnd(1, 3);
    t_ccdl = t_ccds + rnd(0, 3);
    t_ccdmw = t_ccdl + rnd(0, 8);
    t_rtw = rnd(2, 10);
    t_wtrs = rnd(1, 6);
    t_wtrl = t_wtrs + rnd(0, 4);
    t_rtp = rnd(1, 6);
    t_wtp = rnd(4, 16);
    t_rdaact = t_rtp + t_rppb;
    t_wraact = t_wtp + t_rppb;
    t_mrw = rnd(2, 8);
    t_mrd = rnd(2, 8);
    t_rfcab = rnd(20, 60);
    t_rfcpb = rnd(10, 30);
    t_pbr2pbr = rnd(4, 12);
    t_pbr2act = rnd(2, 8);
    t_xp = rnd(2, 6);
    t_cke = rnd(2, 6);
    t_sr = rnd(4, 10);
    t_xsr = rnd(20, 40);
    t_zqcal = rnd(8, 20);
    t_zqlat = rnd(4, 10);
    ca_act = rnd(1, 2);
    ca_col = 1;
    ca_pre = 1;
    ca_ref = 1;
    ca_mr = rnd(1, 2);
    ca_oth = 1;
    bank16 = 1'($urandom % 2);
    refpb_faw = 1'($urandom % 2);
    cfg_ctrl[CTRL_BANK16] = bank16;
  endtask

  // Smallest spacings: ACT on one bank, ACT on another one cycle later, and
  // each column command two cycles after its own ACT.
  task automatic timing_tight();
    timing_random();
    t_rcd = 2;
    t_rppb = 2;
    t_rpab = 2;
    t_rrd = 1;
    t_faw = 4;
    t_ras = 3;
    t_rc = 5;
    t_rtp = 1;
    t_ccds = 1;
    t_ccdl = 2;
    ca_act = 1;
    bank16 = 1'b0;
    refpb_faw = 1'b0;
    cfg_ctrl[CTRL_BANK16] = 1'b0;
  endtask

  // LPDDR5-4800 in 600 MHz controller cycles, bank-group organization
  task automatic timing_top();
    timing_random();
    t_rcd = 11;
    t_rppb = 11;
    t_rpab = 13;
    t_ras = 26;
    t_rc = 37;
    t_rrd = 3;
    t_faw = 12;
    t_ppd = 2;
    t_ccds = 2;
    t_ccdl = 4;
    t_ccdmw = 16;
    t_rtw = 10;
    t_wtrs = 6;
    t_wtrl = 10;
    t_rtp = 5;
    t_wtp = 20;
    t_rdaact = t_rtp + t_rppb;
    t_wraact = t_wtp + t_rppb;
    ca_act = 2;
    ca_col = 1;
    ca_pre = 1;
    bank16 = 1'b0;
    refpb_faw = 1'b0;
    cfg_ctrl[CTRL_BANK16] = 1'b0;
  endtask

  // ==========================================================================
  // Rule scoreboard
  // ==========================================================================

  longint last_act[16], last_rd[16], last_wr[16], last_pre[16];
  longint last_rda[16], last_wra[16], last_refpb[16];
  longint last_rd_bg[4], last_wr_bg[4];
  longint last_rd_any, last_wr_any, last_pre_any, last_prea, last_refab;
  longint last_refpb_any, last_mr, last_pde, last_pdx, last_sre, last_srx;
  longint last_zqs, last_zql, last_cmd;
  int last_cmd_ca;
  int last_cmd_op;
  longint act_window[$];
  int lp_state;  // 0 active, 1 power-down, 2 self-refresh

  bit bank_open[16];
  bit [15:0] bank_row[16];

  task automatic sb_reset();
    for (int b = 0; b < 16; b++) begin
      last_act[b] = NEVER;
      last_rd[b] = NEVER;
      last_wr[b] = NEVER;
      last_pre[b] = NEVER;
      last_rda[b] = NEVER;
      last_wra[b] = NEVER;
      last_refpb[b] = NEVER;
      bank_open[b] = 1'b0;
      bank_row[b] = 16'd0;
    end
    for (int g = 0; g < 4; g++) begin
      last_rd_bg[g] = NEVER;
      last_wr_bg[g] = NEVER;
    end
    last_rd_any = NEVER;
    last_wr_any = NEVER;
    last_pre_any = NEVER;
    last_prea = NEVER;
    last_refab = NEVER;
    last_refpb_any = NEVER;
    last_mr = NEVER;
    last_pde = NEVER;
    last_pdx = NEVER;
    last_sre = NEVER;
    last_srx = NEVER;
    last_zqs = NEVER;
    last_zql = NEVER;
    last_cmd = NEVER;
    last_cmd_ca = 1;
    last_cmd_op = MDC_OP_NOP;
    act_window.delete();
    lp_state = 0;
  endtask

  function automatic int ca_of(int op);
    int v;
    case (op)
      MDC_OP_ACT: v = ca_act;
      MDC_OP_RD, MDC_OP_WR, MDC_OP_MWR: v = ca_col;
      MDC_OP_PRE, MDC_OP_PREA: v = ca_pre;
      MDC_OP_REFAB, MDC_OP_REFPB: v = ca_ref;
      MDC_OP_MRW, MDC_OP_MRR: v = ca_mr;
      default: v = ca_oth;
    endcase
    return (v == 0) ? 1 : v;
  endfunction

  function automatic bit after(longint a, int t, longint now);
    return now >= a + t;
  endfunction

  function automatic bit same_group(int a, int b);
    return !bank16 && (a / 4 == b / 4);
  endfunction

  // Rules for an ACT at cycle now, also used for REFPB counted as an ACT
  function automatic bit act_window_ok(longint now);
    if (act_window.size() < 4) return 1'b1;
    return after(act_window[act_window.size()-4], t_faw, now);
  endfunction

  function automatic bit closing_ok(int b, longint now, bit all_bank);
    bit ok = 1'b1;
    ok &= after(last_pre[b], all_bank ? t_rppb : t_rppb, now);
    ok &= after(last_rda[b], t_rdaact, now);
    ok &= after(last_wra[b], t_wraact, now);
    return ok;
  endfunction

  function automatic bit sb_legal(int op, int bank, longint now);
    bit ok = 1'b1;
    int pair = bank ^ 8;
    ok &= after(last_cmd, last_cmd_ca, now);
    if ((op == MDC_OP_MRW) || (op == MDC_OP_MRR)) ok &= after(last_mr, t_mrw, now);
    else ok &= after(last_mr, t_mrd, now);
    ok &= after(last_refab, t_rfcab, now);
    ok &= after(last_pdx, t_xp, now);
    ok &= after(last_srx, t_xsr, now);
    ok &= after(last_zql, t_zqlat, now);
    if (lp_state == 1) return ok && (op == MDC_OP_PDX) && after(last_pde, t_cke, now);
    if (lp_state == 2) return ok && (op == MDC_OP_SRX) && after(last_sre, t_sr, now);
    case (op)
      MDC_OP_ACT: begin
        ok &= after(last_act[bank], t_rc, now);
        for (int c = 0; c < 16; c++) begin
          if (c != bank) begin
            ok &= after(last_act[c], t_rrd, now);
            if (refpb_faw) ok &= after(last_refpb[c], t_rrd, now);
          end
        end
        ok &= act_window_ok(now);
        ok &= after(last_pre[bank], t_rppb, now);
        ok &= after(last_prea, t_rpab, now);
        ok &= after(last_rda[bank], t_rdaact, now);
        ok &= after(last_wra[bank], t_wraact, now);
        ok &= after(last_refpb[bank], t_rfcpb, now);
        for (int c = 0; c < 16; c++) begin
          if ((c != bank) && (c != (bank ^ 8))) ok &= after(last_refpb[c], t_pbr2act, now);
        end
      end
      MDC_OP_RD, MDC_OP_WR, MDC_OP_MWR: begin
        ok &= after(last_act[bank], t_rcd, now);
        for (int g = 0; g < 4; g++) begin
          bit same = !bank16 && (g == bank / 4);
          if (op == MDC_OP_RD) begin
            ok &= after(last_rd_bg[g], same ? t_ccdl : t_ccds, now);
            ok &= after(last_wr_bg[g], same ? t_wtrl : t_wtrs, now);
          end else begin
            ok &= after(last_wr_bg[g], same ? t_ccdl : t_ccds, now);
          end
        end
        if (op != MDC_OP_RD) ok &= after(last_rd_any, t_rtw, now);
        if (op == MDC_OP_MWR) ok &= after(last_wr[bank], t_ccdmw, now);
      end
      MDC_OP_PRE: begin
        ok &= after(last_act[bank], t_ras, now);
        ok &= after(last_rd[bank], t_rtp, now);
        ok &= after(last_wr[bank], t_wtp, now);
        ok &= after(last_rda[bank], t_rdaact, now);
        ok &= after(last_wra[bank], t_wraact, now);
        ok &= after(last_pre_any, t_ppd, now);
      end
      MDC_OP_PREA: begin
        for (int c = 0; c < 16; c++) begin
          ok &= after(last_act[c], t_ras, now);
          ok &= after(last_rd[c], t_rtp, now);
          ok &= after(last_wr[c], t_wtp, now);
          ok &= after(last_rda[c], t_rdaact, now);
          ok &= after(last_wra[c], t_wraact, now);
        end
        ok &= after(last_pre_any, t_ppd, now);
      end
      MDC_OP_REFPB: begin
        ok &= closing_ok(bank, now, 1'b0) && closing_ok(pair, now, 1'b0);
        ok &= after(last_prea, t_rpab, now);
        ok &= after(last_refpb_any, t_pbr2pbr, now);
        if (refpb_faw) begin
          ok &= act_window_ok(now);
          for (int c = 0; c < 16; c++) begin
            if (c != bank) ok &= after(last_act[c], t_rrd, now);
          end
        end
      end
      MDC_OP_REFAB, MDC_OP_SRE: begin
        for (int c = 0; c < 16; c++) begin
          ok &= closing_ok(c, now, 1'b1);
          ok &= after(last_refpb[c], t_rfcpb, now);
        end
        ok &= after(last_prea, t_rpab, now);
      end
      MDC_OP_MRW, MDC_OP_MRR, MDC_OP_PDE, MDC_OP_ZQS: ;
      MDC_OP_ZQL: ok &= after(last_zqs, t_zqcal, now);
      default: ok = 1'b0;
    endcase
    return ok;
  endfunction

  // Record a command at cycle now
  task automatic sb_record(int op, int bank, bit [15:0] row, bit ap, longint now);
    int pair = bank ^ 8;
    last_cmd = now;
    last_cmd_ca = ca_of(op);
    last_cmd_op = op;
    case (op)
      MDC_OP_ACT: begin
        last_act[bank] = now;
        act_window.push_back(now);
        bank_open[bank] = 1'b1;
        bank_row[bank]  = row;
      end
      MDC_OP_RD: begin
        last_rd[bank] = now;
        last_rd_any = now;
        last_rd_bg[bank16?0 : bank/4] = now;
        if (bank16) for (int g = 0; g < 4; g++) last_rd_bg[g] = now;
        if (ap) begin
          last_rda[bank]  = now;
          bank_open[bank] = 1'b0;
        end
      end
      MDC_OP_WR, MDC_OP_MWR: begin
        last_wr[bank] = now;
        last_wr_any = now;
        last_wr_bg[bank16?0 : bank/4] = now;
        if (bank16) for (int g = 0; g < 4; g++) last_wr_bg[g] = now;
        if (ap) begin
          last_wra[bank]  = now;
          bank_open[bank] = 1'b0;
        end
      end
      MDC_OP_PRE: begin
        last_pre[bank] = now;
        last_pre_any = now;
        bank_open[bank] = 1'b0;
      end
      MDC_OP_PREA: begin
        last_prea = now;
        last_pre_any = now;
        for (int c = 0; c < 16; c++) begin
          last_pre[c]  = now;
          bank_open[c] = 1'b0;
        end
      end
      MDC_OP_REFPB: begin
        last_refpb[bank] = now;
        last_refpb[pair] = now;
        last_refpb_any   = now;
        if (refpb_faw) act_window.push_back(now);
      end
      MDC_OP_REFAB: last_refab = now;
      MDC_OP_MRW, MDC_OP_MRR: last_mr = now;
      MDC_OP_PDE: begin
        last_pde = now;
        lp_state = 1;
      end
      MDC_OP_PDX: begin
        last_pdx = now;
        lp_state = 0;
      end
      MDC_OP_SRE: begin
        last_sre = now;
        lp_state = 2;
      end
      MDC_OP_SRX: begin
        last_srx = now;
        lp_state = 0;
      end
      MDC_OP_ZQS: last_zqs = now;
      MDC_OP_ZQL: last_zql = now;
      default: ;
    endcase
    while (act_window.size() > 4) void'(act_window.pop_front());
  endtask

  // Bank state a command needs
  function automatic bit state_ok(int op, int bank, bit [15:0] row, bit maint);
    bit all_closed = 1'b1;
    for (int c = 0; c < 16; c++) all_closed &= !bank_open[c];
    case (op)
      MDC_OP_ACT: return !bank_open[bank];
      MDC_OP_RD, MDC_OP_WR, MDC_OP_MWR: return bank_open[bank] && (bank_row[bank] == row);
      MDC_OP_PRE: return bank_open[bank];
      MDC_OP_REFPB: return !bank_open[bank] && !bank_open[bank^8];
      MDC_OP_REFAB, MDC_OP_SRE, MDC_OP_PDE: return all_closed;
      default: return 1'b1;
    endcase
  endfunction

  task automatic drive_tm(longint next);
    for (int b = 0; b < 16; b++) begin
      tm_act_ok[b] <= sb_legal(MDC_OP_ACT, b, next);
      tm_rd_ok[b] <= sb_legal(MDC_OP_RD, b, next);
      tm_wr_ok[b] <= sb_legal(MDC_OP_WR, b, next);
      tm_mwr_ok[b] <= sb_legal(MDC_OP_MWR, b, next);
      tm_pre_ok[b] <= sb_legal(MDC_OP_PRE, b, next);
      tm_refpb_ok[b] <= sb_legal(MDC_OP_REFPB, b, next);
    end
    tm_prea_ok  <= sb_legal(MDC_OP_PREA, 0, next);
    tm_refab_ok <= sb_legal(MDC_OP_REFAB, 0, next);
    tm_mrw_ok   <= sb_legal(MDC_OP_MRW, 0, next);
    tm_mrr_ok   <= sb_legal(MDC_OP_MRR, 0, next);
    tm_pde_ok   <= sb_legal(MDC_OP_PDE, 0, next);
    tm_pdx_ok   <= sb_legal(MDC_OP_PDX, 0, next);
    tm_sre_ok   <= sb_legal(MDC_OP_SRE, 0, next);
    tm_srx_ok   <= sb_legal(MDC_OP_SRX, 0, next);
    tm_zqs_ok   <= sb_legal(MDC_OP_ZQS, 0, next);
    tm_zql_ok   <= sb_legal(MDC_OP_ZQL, 0, next);
  endtask

  // ==========================================================================
  // Queue model
  // ==========================================================================

  typedef struct {
    int        id;
    bit        write;
    bit        masked;
    bit [1:0]  port;
    bit [6:0]  bslot;
    bit [3:0]  bank;
    bit [15:0] row;
    bit [5:0]  col;
    longint    t_ins;
  } chunk_t;

  chunk_t pending          [$];
  chunk_t queued           [$];
  bit     slot_used        [4]   [128];
  longint issued_at        [int];
  longint ins_time         [int];
  int     act_col_2 = 0;
  int     act_act_1 = 0;
  int     issue_order      [$];
  int     next_id = 0;
  int     served = 0;
  int     inserted = 0;
  longint max_age = 0;
  longint age_bound = 0;
  int     starve_limit = 0;

  function automatic int alloc_slot(int port);
    for (int s = 0; s < 128; s++) begin
      if (!slot_used[port][s]) begin
        slot_used[port][s] = 1'b1;
        return s;
      end
    end
    return -1;
  endfunction

  task automatic add_chunk(bit write, bit masked, int port, int bank, int row, int col,
                           output int id);
    chunk_t c;
    int s;
    s = alloc_slot(port);
    if (s < 0) $fatal(1, "testbench ran out of buffer slots on port %0d", port);
    c.id = next_id++;
    c.write = write;
    c.masked = write && masked;
    c.port = 2'(port);
    c.bslot = 7'(s);
    c.bank = 4'(bank);
    c.row = 16'(row);
    c.col = 6'(col);
    c.t_ins = 0;
    id = c.id;
    pending.push_back(c);
  endtask

  function automatic int chunk_op(chunk_t c);
    if (!c.write) return MDC_OP_RD;
    return c.masked ? MDC_OP_MWR : MDC_OP_WR;
  endfunction

  // A column command in the slot serves exactly one queued chunk, with every
  // older conflicting chunk already served
  task automatic serve_column(int op, bit [3:0] bank, bit [5:0] col, bit [1:0] port,
                              bit [6:0] bslot, longint now);
    int hit = -1;
    for (int k = 0; k < queued.size(); k++) begin
      if ((queued[k].port == port) && (queued[k].bslot == bslot)) hit = k;
    end
    if (hit < 0)
      $fatal(
          1, "cycle %0d: column for port %0d slot %0d matches no queued chunk", now, port, bslot
      );
    if (chunk_op(queued[hit]) != op)
      $fatal(1, "cycle %0d: chunk %0d issued as op %0d", now, queued[hit].id, op);
    if ((queued[hit].bank != bank) || (queued[hit].col != col))
      $fatal(1, "cycle %0d: chunk %0d issued to the wrong address", now, queued[hit].id);
    if (!bank_open[bank] || (bank_row[bank] != queued[hit].row))
      $fatal(
          1,
          "cycle %0d: chunk %0d issued to row %0h, open row %0h",
          now,
          queued[hit].id,
          queued[hit].row,
          bank_row[bank]
      );
    for (int k = 0; k < hit; k++) begin
      if ((queued[k].bank == queued[hit].bank) && (queued[k].row == queued[hit].row) &&
          (queued[k].col == queued[hit].col) && (queued[k].write || queued[hit].write))
        $fatal(
            1,
            "cycle %0d: chunk %0d passed older chunk %0d on the same address",
            now,
            queued[hit].id,
            queued[k].id
        );
    end
    if (now - queued[hit].t_ins > max_age) max_age = now - queued[hit].t_ins;
    if ((age_bound > 0) && (now - queued[hit].t_ins > age_bound))
      $fatal(
          1,
          "cycle %0d: chunk %0d waited %0d cycles, bound %0d",
          now,
          queued[hit].id,
          now - queued[hit].t_ins,
          age_bound
      );
    issued_at[queued[hit].id] = now;
    issue_order.push_back(queued[hit].id);
    slot_used[queued[hit].port][queued[hit].bslot] = 1'b0;
    queued.delete(hit);
    served++;
  endtask

  // ==========================================================================
  // Maintenance requesters
  // ==========================================================================

  typedef struct {
    int        op;
    int        bank;
    bit        force_now;
    bit [15:0] banks;
    bit [7:0]  mra;
    bit [7:0]  mrop;
    bit        chain;
  } mreq_t;

  mreq_t  mreq_list         [NREQ] [$];
  bit     mreq_on           [NREQ];
  bit     mreq_stale        [NREQ];
  mreq_t  mreq_cur          [NREQ];
  longint mreq_since        [NREQ];
  longint mreq_bound = 0;
  longint mreq_max_wait = 0;
  int     mreq_granted = 0;
  int     pre_dropped = 0;
  longint last_grant_at     [NREQ];

  task automatic add_mreq(int r, int op, int bank, bit force_now, bit [15:0] banks);
    mreq_t m;
    m.op = op;
    m.bank = bank;
    m.force_now = force_now;
    m.banks = banks;
    m.mra = 8'($urandom);
    m.mrop = 8'($urandom);
    m.chain = 1'b0;
    mreq_list[r].push_back(m);
  endtask

  // A forced sequence keeps its mask with no gap, so that no ACT can reopen
  // a bank between the PRE and the refresh.
  task automatic add_mreq_chained(int r, int op, int bank, bit [15:0] banks);
    add_mreq(r, op, bank, 1'b1, banks);
    mreq_list[r][mreq_list[r].size()-1].chain = 1'b1;
  endtask

  function automatic bit [15:0] pair_mask(int b);
    return (16'h1 << b) | (16'h1 << (b ^ 8));
  endfunction

  // ==========================================================================
  // Stimulus state
  // ==========================================================================

  int ins_rate = 100;
  int hold_rate = 0;
  int block_rate = 0;
  bit sched_hold_force = 1'b0;
  longint opportunities = 0;
  longint missed = 0;
  longint turn_count = 0;
  int commands = 0;
  bit mask_seen;
  int urg_held = 0;
  int entry_drops = 0;

  // Inputs change at the falling edge, so the pick seen at the rising edge
  // always matches the inputs of its own cycle.
  always @(negedge clk) begin
    if (!rst_n) begin
      ins_valid  <= 1'b0;
      mreq_valid <= 4'd0;
    end else begin
      // Insertion
      ins_valid <= 1'b0;
      if ((pending.size() > 0) && (int'($urandom % 100) < ins_rate)) begin
        chunk_t c;
        bit urgent;
        bit allow;
        c = pending[0];
        urgent = !c.write && (c.port == 2'd2) && urgent_active;
        allow = c.write ? txq_acc_wr : (urgent ? txq_acc_urg : txq_acc_rd);
        if (allow) begin
          ins_valid <= 1'b1;
          ins_write <= c.write;
          ins_masked <= c.masked;
          ins_port <= c.port;
          ins_bslot <= c.bslot;
          ins_bank <= c.bank;
          ins_row <= c.row;
          ins_col <= c.col;
        end
      end

      // Holds
      sched_hold   <= sched_hold_force || (int'($urandom % 1000) < hold_rate);
      pif_rd_block <= (int'($urandom % 1000) < block_rate);

      // Maintenance requests, held until the command is in the slot register.
      // In its slot cycle a request still shows the granted command, and a
      // PRE whose bank the scheduler shows closed is dropped, as a requester
      // that reads only registered state does.
      for (int r = 0; r < NREQ; r++) begin
        if (mreq_stale[r]) begin
          mreq_stale[r] = 1'b0;
          mreq_valid[r] <= !((r == MDC_MREQ_POWER) && pwr_entry_drop);
          continue;
        end
        if (!mreq_on[r] && (mreq_list[r].size() > 0) &&
            (mreq_list[r][0].chain || ($urandom % 4 == 0))) begin
          mreq_cur[r] = mreq_list[r].pop_front();
          mreq_on[r] = 1'b1;
          mreq_since[r] = cyc;
        end
        // An ACT in the slot register opens the bank at the end of this cycle,
        // so a PRE to it is still needed
        if (mreq_on[r] && (mreq_cur[r].op == MDC_OP_PRE) && !sched_bank_open[mreq_cur[r].bank] &&
            !(slot_valid && (slot_op == MDC_OP_ACT) && (slot_bank == 4'(mreq_cur[r].bank)))) begin
          mreq_on[r] = 1'b0;
          pre_dropped++;
          // The chained request follows at once, so that the mask has no gap
          if ((mreq_list[r].size() > 0) && mreq_list[r][0].chain) begin
            mreq_cur[r] = mreq_list[r].pop_front();
            mreq_on[r] = 1'b1;
            mreq_since[r] = cyc;
          end
        end
        mreq_valid[r] <= mreq_on[r];
        mreq_op[r*5+:5] <= 5'(mreq_cur[r].op);
        mreq_bank[r*4+:4] <= 4'(mreq_cur[r].bank);
        mreq_force[r] <= mreq_cur[r].force_now;
        mreq_banks[r*16+:16] <= mreq_cur[r].banks;
        mreq_mra[r*8+:8] <= mreq_cur[r].mra;
        mreq_mrop[r*8+:8] <= mreq_cur[r].mrop;
      end
    end
  end

  // ==========================================================================
  // Slot register and per-cycle checks
  // ==========================================================================

  // Fields of the last pick, for the slot register check
  typedef struct packed {
    logic        valid;
    logic [4:0]  op;
    logic [3:0]  bank;
    logic [15:0] row;
    logic [5:0]  col;
    logic        ap;
    logic [7:0]  mra;
    logic [7:0]  mrop;
    logic [5:0]  qidx;
    logic [1:0]  port;
    logic [6:0]  bslot;
    logic        maint;
    logic [1:0]  mreq;
  } slot_t;

  slot_t last_pick;

  // The slot holds the pick of the cycle before, with every field of its
  // command, and NOP with no pick
  task automatic check_slot();
    bit dropped;
    dropped = last_pick.valid && last_pick.maint && (last_pick.mreq == 2'(MDC_MREQ_POWER)) &&
        pwr_entry_drop;
    if (slot_valid !== (last_pick.valid && !dropped))
      $fatal(
          1,
          "cycle %0d: slot_valid %b after pick_valid %b, entry drop %b",
          cyc,
          slot_valid,
          last_pick.valid,
          pwr_entry_drop
      );
    // A dropped entry never happened, so the model leaves its power state
    if (dropped) begin
      entry_drops++;
      if (last_pick.op inside {MDC_OP_PDE, MDC_OP_SRE}) lp_state = 0;
    end
    if (!last_pick.valid && (slot_op !== MDC_OP_NOP))
      $fatal(1, "cycle %0d: slot op %0d without a pick", cyc, slot_op);
    if (last_pick.valid && ((slot_op !== last_pick.op) || (slot_bank !== last_pick.bank) ||
                            (slot_ap !== last_pick.ap) || (slot_maint !== last_pick.maint)))
      $fatal(1, "cycle %0d: slot command differs from the pick before it", cyc);
    if (last_pick.valid && last_pick.maint && ((slot_mra !== last_pick.mra) ||
                                               (slot_mrop !== last_pick.mrop) ||
                                               (slot_mreq !== last_pick.mreq)))
      $fatal(1, "cycle %0d: slot maintenance fields differ from the pick", cyc);
    if (last_pick.valid && !last_pick.maint && ((slot_row !== last_pick.row) ||
                                                (slot_col !== last_pick.col) ||
                                                (slot_qidx !== last_pick.qidx) ||
                                                (slot_port !== last_pick.port) ||
                                                (slot_bslot !== last_pick.bslot)))
      $fatal(1, "cycle %0d: slot traffic fields differ from the pick", cyc);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      last_pick <= '0;
      tm_act_ok <= '0;
      tm_rd_ok <= '0;
      tm_wr_ok <= '0;
      tm_mwr_ok <= '0;
      tm_pre_ok <= '0;
      tm_refpb_ok <= '0;
      {tm_prea_ok, tm_refab_ok, tm_mrw_ok, tm_mrr_ok, tm_pde_ok, tm_pdx_ok} <= '0;
      {tm_sre_ok, tm_srx_ok, tm_zqs_ok, tm_zql_ok} <= '0;
    end else begin
      check_slot();
      check_pick();
      check_group_spread();
      measure_heads();
      if (ins_valid) begin
        chunk_t c;
        c = pending.pop_front();
        c.t_ins = cyc;
        ins_time[c.id] = cyc;
        queued.push_back(c);
        inserted++;
      end
      if (sched_turn) turn_count++;
      if (txq_wr_starved && !txq_acc_urg && !txq_acc_rd) urg_held++;

      // The pick of this cycle is the slot command of the next one
      if (pick_valid) begin
        longint now;
        now = cyc + 1;
        if (!sb_legal(int'(pick_op), int'(pick_bank), now))
          $fatal(1, "cycle %0d: op %0d bank %0d breaks a timing rule", now, pick_op, pick_bank);
        if (!state_ok(int'(pick_op), int'(pick_bank), pick_row, pick_maint) && !pick_maint)
          $fatal(
              1,
              "cycle %0d: op %0d bank %0d row %0h against bank state",
              now,
              pick_op,
              pick_bank,
              pick_row
          );
        if (pick_maint && !state_ok(int'(pick_op), int'(pick_bank), pick_row, 1'b1))
          $fatal(1, "cycle %0d: maintenance op %0d with banks open", now, pick_op);
        if (!pick_maint && (pick_op == MDC_OP_RD || pick_op == MDC_OP_WR ||
                            pick_op == MDC_OP_MWR)) begin
          if (now - last_act[pick_bank] == 2) act_col_2++;
          serve_column(int'(pick_op), pick_bank, pick_col, pick_port, pick_bslot, now);
        end
        if ((pick_op == MDC_OP_ACT) && (last_cmd == now - 1) && (last_cmd_op == MDC_OP_ACT))
          act_act_1++;
        sb_record(int'(pick_op), int'(pick_bank), pick_row, pick_ap, now);
        commands++;
      end
      drive_tm(cyc + 2);

      last_pick <= '{
          pick_valid,
          pick_op,
          pick_bank,
          pick_row,
          pick_col,
          pick_ap,
          pick_mra,
          pick_mrop,
          pick_qidx,
          pick_port,
          pick_bslot,
          pick_maint,
          pick_mreq
      };
    end
  end

  // Row of the queue entry that a head names
  function automatic bit [15:0] head_row_of(int b);
    int idx = int'(u_sched.u_head.head_idx_h[b]);
    return txq_row[idx*16+:16];
  endfunction

  // Checks on the pick against the inputs of its own cycle
  task automatic check_pick();
    bit [15:0] masked_banks = 16'd0;
    bit is_col = (pick_op == MDC_OP_RD) || (pick_op == MDC_OP_WR) || (pick_op == MDC_OP_MWR);
    for (int r = 0; r < NREQ; r++) begin
      if (mreq_valid[r] && mreq_force[r]) masked_banks |= mreq_banks[r*16+:16];
      if (mreq_grant[r] && !mreq_valid[r]) $fatal(1, "grant to idle requester %0d", r);
    end
    if ($countones(mreq_grant) > 1) $fatal(1, "two maintenance grants in one cycle");
    if (pick_valid && !pick_maint) begin
      if (!init_done) $fatal(1, "cycle %0d: traffic command before init_done", cyc);
      if (sched_hold) $fatal(1, "cycle %0d: traffic command under sched_hold", cyc);
      if ((is_col || pick_op == MDC_OP_ACT) && masked_banks[pick_bank])
        $fatal(
            1, "cycle %0d: op %0d to bank %0d masked by a forced request", cyc, pick_op, pick_bank
        );
      if (masked_banks != 0) mask_seen = 1'b1;
    end
    if (pick_valid && pif_rd_block && (pick_op == MDC_OP_RD || pick_op == MDC_OP_MRR))
      $fatal(1, "cycle %0d: read picked under pif_rd_block", cyc);
    if (pick_maint != |mreq_grant) $fatal(1, "cycle %0d: pick_maint without a grant", cyc);
    for (int r = 0; r < NREQ; r++) begin
      if (mreq_grant[r]) begin
        if ((pick_mreq != 2'(r)) || (pick_op != 5'(mreq_cur[r].op)))
          $fatal(1, "cycle %0d: grant %0d does not match the pick", cyc, r);
        if (cyc - mreq_since[r] > mreq_max_wait) mreq_max_wait = cyc - mreq_since[r];
        if (slot_valid && slot_maint && (slot_mreq == 2'(r)))
          $fatal(1, "cycle %0d: requester %0d granted while its command is in the slot", cyc, r);
        mreq_on[r] = 1'b0;
        mreq_stale[r] = 1'b1;
        mreq_granted++;
        last_grant_at[r] = cyc;
      end else if (mreq_on[r] && mreq_cur[r].force_now && (mreq_bound > 0) &&
                   (cyc - mreq_since[r] > mreq_bound)) begin
        $fatal(1, "cycle %0d: forced request %0d waited past %0d cycles", cyc, r, mreq_bound);
      end
    end
  endtask

  // Column commands of class 4 go to another bank group than the last column
  // command whenever such a head is legal (Interface Specification, section
  // 11.2). Starved and urgent heads are exempt.
  int last_col_group = 0;
  longint spread_checks = 0;
  longint spread_far = 0;

  task automatic check_group_spread();
    bit [15:0] masked_banks = 16'd0;
    bit picked_col = pick_valid && !pick_maint &&
        ((pick_op == MDC_OP_RD) || (pick_op == MDC_OP_WR) || (pick_op == MDC_OP_MWR));
    int pick_group = int'(pick_bank) / 4;
    if (!picked_col) return;
    for (int r = 0; r < NREQ; r++) begin
      if (mreq_valid[r] && mreq_force[r]) masked_banks |= mreq_banks[r*16+:16];
    end
    if (!bank16 && !u_sched.head_starve_h[pick_bank] && !u_sched.head_urg_h[pick_bank]) begin
      spread_checks++;
      if (pick_group != last_col_group) spread_far++;
      else begin
        for (int b = 0; b < 16; b++) begin
          int op = int'(u_sched.head_op[b*5+:5]);
          bit cur = sched_dir_write ? u_sched.head_wr_eff_h[b] : u_sched.head_rd_eff_h[b];
          bit is_col = (op == MDC_OP_RD) || (op == MDC_OP_WR) || (op == MDC_OP_MWR);
          if ((b / 4 != last_col_group) && is_col && cur && u_sched.head_usable[b] &&
              !u_sched.head_depblk_h[b] && !masked_banks[b] &&
              !(op == MDC_OP_RD && pif_rd_block) &&
              !(op == MDC_OP_RD && u_sched.head_first_wr) &&
              !((op == MDC_OP_WR || op == MDC_OP_MWR) && u_sched.head_first_rd) && sb_legal(
                  op, b, cyc + 1
              ) && state_ok(
                  op, b, head_row_of(b), 1'b0
              ))
            $fatal(
                1,
                "cycle %0d: column to bank %0d in the last group while bank %0d was legal",
                cyc,
                pick_bank,
                b
            );
        end
      end
    end
    last_col_group = pick_group;
  endtask

  // A head that the scheduler would issue, legal by the rules, in a cycle
  // with no pick is a missed first legal cycle.
  task automatic measure_heads();
    bit any_ready = 1'b0;
    bit [15:0] masked_banks = 16'd0;
    for (int r = 0; r < NREQ; r++) begin
      if (mreq_valid[r] && mreq_force[r]) masked_banks |= mreq_banks[r*16+:16];
    end
    if (!init_done || sched_hold || lp_state != 0 || |(mreq_valid & mreq_force)) return;
    for (int b = 0; b < 16; b++) begin
      int op = int'(u_sched.head_op[b*5+:5]);
      bit usable = u_sched.head_usable[b];
      bit cur = sched_dir_write ? u_sched.head_wr_eff_h[b] : u_sched.head_rd_eff_h[b];
      bit is_col = (op == MDC_OP_RD) || (op == MDC_OP_WR) || (op == MDC_OP_MWR);
      bit intended = usable && (cur || u_sched.head_starve_h[b] ||
                                (is_col && u_sched.head_urg_h[b]));
      if (is_col) intended &= !u_sched.head_depblk_h[b] && !(op == MDC_OP_RD && pif_rd_block);
      // The oldest starved entry bars the other direction's column commands
      if (op == MDC_OP_RD) intended &= !u_sched.head_first_wr;
      if (op == MDC_OP_WR || op == MDC_OP_MWR) intended &= !u_sched.head_first_rd;
      if (op == MDC_OP_PRE)
        intended &= u_sched.head_starve_h[b] || u_sched.head_urg_h[b] || !u_sched.s1_hitsum_a[b];
      if (intended && sb_legal(
              op, b, cyc + 1
          ) && state_ok(
              op, b, head_row_of(b), 1'b0
          ) && !(is_col && bank_row[b] != head_row_of(
              b
          )))
        any_ready = 1'b1;
    end
    if (any_ready) begin
      opportunities++;
      if (!pick_valid) missed++;
    end
  endtask

  // ==========================================================================
  // Test phases
  // ==========================================================================

  task automatic set_config(int urg_rsv, int wr_cap, int starve, int wr_hi, int wr_lo, int bmin,
                            int bmax, int page);
    cfg_txq = (32'(starve) << TXQ_STARVE_LSB) | (32'(wr_cap) << TXQ_WR_CAP_LSB) |
        (32'(urg_rsv) << TXQ_URG_RSV_LSB);
    cfg_sched0 = (32'(bmax) << SCHED_BATCH_MAX_LSB) | (32'(bmin) << SCHED_BATCH_MIN_LSB) |
        (32'(wr_lo) << SCHED_WR_LO_LSB) | (32'(wr_hi) << SCHED_WR_HI_LSB);
    cfg_sched1 = 32'(page) << SCHED_PAGE_LSB;
    starve_limit = starve;
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    init_done = 1'b0;
    sb_reset();
    last_col_group = 0;
    pending.delete();
    queued.delete();
    for (int p = 0; p < 4; p++) for (int s = 0; s < 128; s++) slot_used[p][s] = 1'b0;
    for (int r = 0; r < NREQ; r++) begin
      mreq_list[r].delete();
      mreq_on[r] = 1'b0;
      mreq_stale[r] = 1'b0;
      mreq_cur[r] = '{default: 0};
    end
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
  endtask

  function automatic longint spacing_sum();
    return longint'(t_rc + t_rcd + t_wtp + t_wraact + t_rdaact + t_rpab + t_rfcab + t_rfcpb +
                    t_xsr + t_xp + t_zqcal + t_zqlat + t_mrw + t_mrd + t_faw + t_ccdmw +
                    t_rtw + t_wtrl + t_pbr2pbr + t_sr + t_cke + 16);
  endfunction

  task automatic wait_drain(int limit, string name);
    int waited = 0;
    while ((pending.size() > 0) || (queued.size() > 0) || (u_txq.txq_count != 0) ||
           (mreq_on[0] || mreq_on[1] || mreq_on[2] || mreq_on[3]) ||
           (mreq_list[0].size() + mreq_list[1].size() + mreq_list[2].size() +
            mreq_list[3].size() > 0)) begin
      @(posedge clk);
      waited++;
      if (waited > limit)
        $fatal(
            1,
            "%s: not drained after %0d cycles (%0d pending, %0d queued, count %0d)",
            name,
            limit,
            pending.size(),
            queued.size(),
            u_txq.txq_count
        );
    end
    repeat (8) @(posedge clk);
    if (u_txq.txq_count != 0) $fatal(1, "%s: queue count %0d after drain", name, u_txq.txq_count);
  endtask

  // --------------------------------------------------------------------------
  // Directed cases
  // --------------------------------------------------------------------------

  task automatic open_row(int bank, int row);
    int id;
    add_chunk(1'b0, 1'b0, 0, bank, row, 63, id);
    wait_drain(2000, "open row");
  endtask

  task automatic case_mwr_stream();
    int id;
    longint times[$];
    timing_random();
    t_ccdmw = t_ccdl + 6;
    set_config(2, 40, 0, 4, 1, 0, 63, 0);
    do_reset();
    init_done = 1'b1;
    for (int k = 0; k < 16; k++) add_chunk(1'b1, 1'b1, k % 4, 3, 5, k, id);
    wait_drain(5000, "masked-write stream");
    for (int k = 0; k < 16; k++) times.push_back(issued_at[id-15+k]);
    times.sort();
    for (int k = 1; k < 16; k++) begin
      if (times[k] - times[k-1] != t_ccdmw)
        $fatal(1, "masked writes %0d cycles apart, tCCDMW %0d", times[k] - times[k-1], t_ccdmw);
    end
    $display("case mwr_stream: 16 masked writes, tCCDMW %0d", t_ccdmw);
  endtask

  task automatic case_row_miss();
    int ids[$];
    int id;
    timing_tight();
    set_config(2, 40, 0, 40, 1, 0, 63, 1);
    do_reset();
    init_done = 1'b1;
    for (int k = 0; k < 24; k++) begin
      add_chunk(1'b0, 1'b0, 0, (k * 5) % 16, 100 + k, k % 64, id);
      ids.push_back(id);
    end
    act_col_2 = 0;
    act_act_1 = 0;
    wait_drain(5000, "row-miss stream");
    if (act_col_2 != 24)
      $fatal(1, "%0d of 24 reads went out two cycles after their ACT", act_col_2);
    if (act_act_1 == 0) $fatal(1, "no ACT followed another ACT on the next cycle");
    $display("case row_miss: 24 reads, %0d reads two cycles after ACT, %0d ACT pairs", act_col_2,
             act_act_1);
  endtask

  task automatic case_read_behind_write_hit();
    int w;
    int r;
    timing_random();
    set_config(2, 40, 0, 30, 1, 0, 63, 0);
    do_reset();
    init_done = 1'b1;
    open_row(5, 100);
    add_chunk(1'b0, 1'b0, 0, 5, 200, 4, r);
    add_chunk(1'b1, 1'b0, 1, 5, 100, 3, w);
    wait_drain(5000, "read behind write hit");
    if (issued_at[r] > issued_at[w])
      $fatal(1, "read to another row waited for a write hit of the other direction");
    $display("case read_behind_write_hit: read at %0d, write at %0d", issued_at[r], issued_at[w]);
  endtask

  task automatic case_read_on_write();
    int w;
    int r;
    int id;
    longint turns;
    timing_random();
    set_config(2, 40, 0, 40, 1, 0, 63, 0);
    do_reset();
    init_done = 1'b1;
    for (int k = 0; k < 12; k++) add_chunk(1'b0, 1'b0, 0, k % 4, 7, k, id);
    add_chunk(1'b1, 1'b0, 1, 9, 40, 2, w);
    add_chunk(1'b0, 1'b0, 2, 9, 40, 2, r);
    for (int k = 0; k < 12; k++) add_chunk(1'b0, 1'b0, 0, k % 4, 7, 20 + k, id);
    turns = turn_count;
    wait_drain(5000, "read waiting on a write");
    if (issued_at[w] > issued_at[r]) $fatal(1, "read passed the write it depends on");
    if (turn_count != turns) $fatal(1, "write released only by a batch switch");
    $display("case read_on_write: write at %0d, read at %0d, no turnaround", issued_at[w],
             issued_at[r]);
  endtask

  task automatic case_starved_under_hits();
    int victim;
    int id;
    longint bound;
    timing_random();
    set_config(2, 40, 64, 40, 1, 0, 63, 0);
    do_reset();
    init_done = 1'b1;
    open_row(2, 10);
    for (int k = 0; k < 4; k++) add_chunk(1'b0, 1'b0, k % 2, 2, 10, k, id);
    add_chunk(1'b0, 1'b0, 3, 2, 11, 0, victim);
    for (int k = 0; k < 120; k++) add_chunk(1'b0, 1'b0, k % 2, 2, 10, k % 64, id);
    ins_rate = 60;
    bound = 64 + 2 * (t_ras + t_rtp + t_rppb + t_rcd + t_ccdl) + 40;
    wait_drain(20000, "starved entry under a hit stream");
    ins_rate = 100;
    if (victim_age(victim) > bound)
      $fatal(1, "starved entry waited %0d cycles, bound %0d", victim_age(victim), bound);
    $display("case starved_under_hits: waited %0d cycles, bound %0d", victim_age(victim), bound);
  endtask

  function automatic longint victim_age(int id);
    return issued_at[id] - ins_time[id];
  endfunction

  task automatic case_stale_head();
    int id;
    timing_random();
    set_config(2, 40, 0, 40, 1, 0, 63, 0);
    do_reset();
    init_done = 1'b1;
    for (int offset = 0; offset < 12; offset++) begin
      open_row(7, 300);
      repeat (offset) @(negedge clk);
      add_mreq(0, MDC_OP_PRE, 7, 1'b1, 16'h0080);
      repeat (6 - offset / 2) @(negedge clk);
      add_chunk(1'b0, 1'b0, 2, 7, 300, offset, id);
      wait_drain(3000, "stale head");
    end
    $display("case stale_head: maintenance PRE against a new hit, 12 offsets");
  endtask

  task automatic case_two_starved();
    int w;
    int r;
    int id;
    timing_random();
    set_config(2, 40, 48, 40, 1, 0, 63, 0);
    do_reset();
    init_done = 1'b1;
    sched_hold_force = 1'b1;
    add_chunk(1'b1, 1'b0, 1, 1, 77, 9, w);
    add_chunk(1'b0, 1'b0, 0, 1, 77, 9, r);
    add_chunk(1'b1, 1'b1, 1, 1, 78, 9, id);
    add_chunk(1'b0, 1'b0, 3, 1, 78, 9, id);
    repeat (120) @(posedge clk);
    sched_hold_force = 1'b0;
    wait_drain(3000, "two starved entries");
    if (issued_at[w] > issued_at[r]) $fatal(1, "starved read passed its write");
    $display("case two_starved: both served, write at %0d, read at %0d", issued_at[w],
             issued_at[r]);
  endtask

  task automatic case_urgent_vs_starved_write();
    int w;
    int id;
    longint bound;
    timing_random();
    set_config(4, 40, 96, 40, 1, 0, 63, 0);
    do_reset();
    init_done = 1'b1;
    urgent_active = 1'b1;
    // Reads queue ahead of the write and arrive faster than they drain, so
    // a read is eligible throughout and only starvation can turn the batch.
    urg_held = 0;
    for (int k = 0; k < 60; k++) begin
      if (k == 4) add_chunk(1'b1, 1'b0, 1, 6, 12, 1, w);
      add_chunk(1'b0, 1'b0, 2, k % 16, 500 + k % 3, k % 64, id);
    end
    bound = 96 + 4 * (t_rc + t_rtw + t_wtp + t_rcd) + 80;
    wait_drain(8000, "urgent reads against a starved write");
    urgent_active = 1'b0;
    if (victim_age(w) > bound)
      $fatal(1, "starved write waited %0d cycles, bound %0d", victim_age(w), bound);
    if (urg_held == 0) $fatal(1, "reads were never held behind the starved write");
    $display("case urgent_vs_starved_write: write waited %0d cycles, bound %0d", victim_age(w),
             bound);
  endtask

  // A row-hit read queued behind the first of a train of writes to another
  // bank of its group, spaced under tWTR_L. Once the read is the oldest
  // starved entry it holds the direction at read and bars every WR, so it
  // waits at most one tWTR_L after the last write before it (section 11.3).
  // Two programmings turn the direction for each write: BATCH_MIN 0 with
  // WR_HI 1, and STARVE 1, with which every write passes its own limit.
  // An urgent display read heads its bank on a row miss, and its PRE goes out
  // although an older read still hits the open row
  task automatic case_urgent_row_miss();
    int urgent;
    int hit;
    int id;
    int first;
    int pos;
    longint released;
    longint bound;
    timing_top();
    set_config(4, 40, 0, 40, 1, 0, 63, 0);
    do_reset();
    init_done = 1'b1;
    open_row(4, 1000);
    sched_hold_force = 1'b1;
    add_chunk(1'b0, 1'b0, 0, 4, 1000, 1, hit);
    for (int k = 0; k < 18; k++) begin
      add_chunk(1'b0, 1'b0, (k % 3 == 2) ? 3 : k % 3, 4, 2000 + k, k, id);
    end
    urgent_active = 1'b1;
    add_chunk(1'b0, 1'b0, 2, 4, 3000, 5, urgent);
    while (pending.size() > 0) @(posedge clk);
    repeat (8) @(posedge clk);
    first = issue_order.size();
    released = cyc;
    sched_hold_force = 1'b0;
    wait_drain(20000, "urgent read on a row miss");
    urgent_active = 1'b0;
    pos = -1;
    for (int k = first; k < issue_order.size(); k++) begin
      if (issue_order[k] == urgent) pos = k - first;
    end
    if (pos < 0) $fatal(1, "urgent read not served");
    if ((pos > 1) || ((pos == 1) && (issue_order[first] != hit)))
      $fatal(1, "urgent read served after %0d older reads of its bank", pos);
    bound = t_rtp + t_rppb + t_rcd + 16;
    if (issued_at[urgent] - released > bound)
      $fatal(1, "urgent read served %0d cycles after the hold, bound %0d",
             issued_at[urgent] - released, bound);
    $display("case urgent_row_miss: urgent read %0d cycles after the hold, position %0d",
             issued_at[urgent] - released, pos);
  endtask

  task automatic case_starved_read_write_train();
    int starve_of[2] = '{8, 1};
    int bmin_of[2] = '{0, 2};
    int wr_hi_of[2] = '{1, 4};
    for (int p = 0; p < 2; p++) begin
      int r;
      int id;
      int spacing;
      longint wait_cycles;
      longint bound;
      timing_random();
      t_wtrs = 3;
      t_wtrl = 12;
      spacing = t_wtrl - 2;
      set_config(2, 48, starve_of[p], wr_hi_of[p], 0, bmin_of[p], 8, 0);
      do_reset();
      init_done = 1'b1;
      open_row(0, 50);
      open_row(1, 60);
      for (int k = 0; k < 40; k++) begin
        add_chunk(1'b1, 1'b0, 1, 1, 60, k % 64, id);
        if (k == 0) add_chunk(1'b0, 1'b0, 3, 0, 50, 5, r);
        repeat (spacing) @(posedge clk);
      end
      wait_drain(5000, "starved read against a write train");
      wait_cycles = issued_at[r] - ins_time[r] - longint'(starve_of[p]);
      bound = longint'(t_wtrl + t_rtw + 4 * t_ccdl + 24);
      $display("case starved_read_write_train: STARVE %0d, BATCH_MIN %0d, WR_HI %0d, read waited %0d cycles past STARVE, bound %0d",
               starve_of[p], bmin_of[p], wr_hi_of[p], wait_cycles, bound);
      if (wait_cycles > bound)
        $fatal(1, "starved read waited %0d cycles past STARVE behind a write train, bound %0d",
               wait_cycles, bound);
    end
  endtask

  // Bank-interleaved stream, one port, at the top set point
  task automatic case_stream(bit write);
    int id;
    int first;
    longint t0;
    longint t1;
    timing_top();
    set_config(2, 48, 0, 60, 1, 0, 63, 0);
    do_reset();
    init_done = 1'b1;
    first = next_id;
    for (int k = 0; k < 1024; k++) begin
      add_chunk(write, 1'b0, 1, k % 16, k / 1024, (k / 16) % 64, id);
      while (pending.size() > 32) @(posedge clk);
    end
    wait_drain(20000, "stream");
    t0 = issued_at[first];
    t1 = issued_at[first];
    for (int k = first; k <= id; k++) begin
      if (issued_at[k] < t0) t0 = issued_at[k];
      if (issued_at[k] > t1) t1 = issued_at[k];
    end
    $display("case stream %s: 1024 chunks in %0d cycles, data bus %0.1f%% busy",
             write ? "write" : "read", t1 - t0 + 2, 100.0 * 2048 / (t1 - t0 + 2));
  endtask

  // Reset with work queued, then a chunk offered in the first cycle after it
  task automatic case_reset_mid_traffic();
    int id;
    timing_random();
    set_config(2, 40, 300, 16, 2, 2, 32, 2);
    do_reset();
    init_done = 1'b1;
    for (int k = 0; k < 200; k++) begin
      add_chunk(($urandom % 3) == 0, 1'b0, k % 4, int'($urandom % 16), int'($urandom % 4),
                int'($urandom % 8), id);
    end
    repeat (150) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    inserted -= queued.size();
    sb_reset();
    pending.delete();
    queued.delete();
    for (int p = 0; p < 4; p++) for (int s = 0; s < 128; s++) slot_used[p][s] = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    if (u_txq.txq_count != 0) $fatal(1, "queue not empty after reset");
    add_chunk(1'b0, 1'b0, 0, 4, 9, 1, id);
    add_chunk(1'b1, 1'b1, 3, 4, 9, 1, id);
    wait_drain(3000, "reset in mid-traffic");
    $display("case reset_mid_traffic: queue empty after reset, two chunks served after it");
  endtask

  // --------------------------------------------------------------------------
  // Random traffic with maintenance
  // --------------------------------------------------------------------------

  task automatic gen_maint();
    case ($urandom % 6)
      0: begin
        int b = int'($urandom % 8);
        add_mreq(0, MDC_OP_PRE, b, 1'b1, pair_mask(b));
        add_mreq_chained(0, MDC_OP_PRE, b ^ 8, pair_mask(b));
        add_mreq_chained(0, MDC_OP_REFPB, b, pair_mask(b));
      end
      1: begin
        add_mreq(0, MDC_OP_PREA, 0, 1'b1, 16'hffff);
        add_mreq_chained(0, MDC_OP_REFAB, 0, 16'hffff);
      end
      2: begin
        add_mreq(1, MDC_OP_ZQS, 0, 1'b0, 16'h0);
        add_mreq(1, MDC_OP_ZQL, 0, 1'b0, 16'h0);
        add_mreq(1, MDC_OP_MRR, 0, 1'b0, 16'h0);
      end
      3: begin
        add_mreq(2, MDC_OP_PREA, 0, 1'b1, 16'hffff);
        if ($urandom % 2 == 0) begin
          add_mreq_chained(2, MDC_OP_PDE, 0, 16'hffff);
          add_mreq_chained(2, MDC_OP_PDX, 0, 16'hffff);
        end else begin
          add_mreq_chained(2, MDC_OP_SRE, 0, 16'hffff);
          add_mreq_chained(2, MDC_OP_SRX, 0, 16'hffff);
        end
      end
      4: add_mreq(3, MDC_OP_MRW, 0, 1'b0, 16'h0);
      default: begin
        int b = int'($urandom % 16);
        add_mreq(3, MDC_OP_PRE, b, 1'b0, 16'h0);
      end
    endcase
  endtask

  task automatic case_random(int chunks, bit with_maint);
    int id;
    int hot_row[16];
    int page = int'($urandom % 3);
    timing_random();
    set_config(int'($urandom % 5), 16 + int'($urandom % 32), 200 + int'($urandom % 300),
               8 + int'($urandom % 24), int'($urandom % 6), int'($urandom % 8),
               8 + int'($urandom % 40), page);
    do_reset();
    repeat (20) @(posedge clk);
    init_done  = 1'b1;
    hold_rate  = 10;
    block_rate = 30;
    ins_rate   = 50 + int'($urandom % 50);
    age_bound  = longint'(starve_limit) + 48 * spacing_sum();
    mreq_bound = 4 * spacing_sum() + 200;
    for (int b = 0; b < 16; b++) hot_row[b] = int'($urandom % 8);
    for (int k = 0; k < chunks; k++) begin
      bit write = ($urandom % 3) == 0;
      int bank = int'($urandom % 16);
      int row = ($urandom % 2 == 0) ? hot_row[bank] : int'($urandom % 8);
      int col = int'($urandom % 8);
      int port = int'($urandom % 4);
      add_chunk(write, ($urandom % 4) == 0, port, bank, row, col, id);
      if (with_maint && ($urandom % 40 == 0)) gen_maint();
      while (pending.size() > 32) @(posedge clk);
      urgent_active = ($urandom % 64) < 20;
    end
    wait_drain(200000, "random traffic");
    hold_rate = 0;
    block_rate = 0;
    age_bound = 0;
    mreq_bound = 0;
    urgent_active = 1'b0;
    $display("case random: %0d chunks, page %0d, max age %0d, max maintenance wait %0d", chunks,
             page, max_age, mreq_max_wait);
  endtask

  // --------------------------------------------------------------------------
  // Other-direction ACT under a read stream
  // --------------------------------------------------------------------------

  // A write to a closed bank waits below WR_HI while a read batch streams row
  // hits on another bank. Its ACT is of the lowest class, and the read stream
  // leaves at least tCCD_L - 1 free cycles in every tCCD_L, so the ACT must
  // go out long before the reads run dry and the direction turns.
  // Reset, initialization done and every chunk inserted at once
  task automatic start_directed();
    do_reset();
    init_done = 1'b1;
    ins_rate  = 100;
  endtask

  // --------------------------------------------------------------------------
  // Power-state entry dropped in its slot cycle
  // --------------------------------------------------------------------------
  // With the drop raised, a granted PDE and SRE leave the slot empty, the
  // bank table does not enter a power state, and traffic is served right
  // after. With the drop clear the same entries go out.
  task automatic entry_drop_one(int op, int exit_op, bit drop, int bank, inout int id);
    int    drops0 = entry_drops;
    int    waited = 0;
    longint t_slot = -1;
    pwr_entry_drop = drop;
    add_mreq(2, op, 0, 1'b1, 16'hffff);
    if (!drop) add_mreq_chained(2, exit_op, 0, 16'hffff);
    while (t_slot < 0) begin
      @(negedge clk);
      if (last_pick.valid && last_pick.maint && (last_pick.op == 5'(op))) t_slot = cyc;
      if (++waited > 2000) $fatal(1, "entry op %0d never granted", op);
    end
    if (drop) begin
      if (slot_valid) $fatal(1, "cycle %0d: entry op %0d on the slot against the drop", cyc, op);
      @(posedge clk);
      @(negedge clk);
      if (u_sched.sched_lowpower) $fatal(1, "bank table in a power state after a dropped entry");
      if (entry_drops != drops0 + 1) $fatal(1, "entry drop not counted once");
    end else if (!slot_valid || (slot_op != 5'(op))) begin
      $fatal(1, "cycle %0d: entry op %0d missing from the slot", cyc, op);
    end
    wait_drain(4000, "entry drop requests");
    pwr_entry_drop = 1'b0;
    add_chunk(1'b0, 1'b0, 0, bank, 3, 1, id);
    wait_drain(4000, "read after the entry");
  endtask

  task automatic case_entry_drop();
    int id;
    timing_random();
    // Closed page policy, so that every read leaves its bank closed
    set_config(2, 40, 0, 40, 1, 0, 0, 1);
    start_directed();
    repeat (20) @(posedge clk);
    entry_drop_one(MDC_OP_PDE, MDC_OP_PDX, 1'b1, 3, id);
    entry_drop_one(MDC_OP_SRE, MDC_OP_SRX, 1'b1, 5, id);
    entry_drop_one(MDC_OP_PDE, MDC_OP_PDX, 1'b0, 7, id);
    entry_drop_one(MDC_OP_SRE, MDC_OP_SRX, 1'b0, 9, id);
    $display("case entry_drop: %0d entries dropped in the slot, 2 sent", entry_drops);
    if (entry_drops != 2) $fatal(1, "%0d entries dropped, expected 2", entry_drops);
  endtask

  // --------------------------------------------------------------------------
  // ACT right after PDX
  // --------------------------------------------------------------------------
  // A read to a closed bank waits in the queue through power-down. Its ACT
  // goes out exactly tXP after the PDX (Interface Specification, section
  // 5.4, no exception for the command after an exit).
  task automatic case_act_after_pdx();
    int     id;
    int     waited = 0;
    longint t_pdx = -1;
    longint t_act = -1;
    timing_random();
    t_xp  = 3;
    t_cke = 3;
    set_config(2, 40, 0, 40, 1, 0, 0, 1);
    start_directed();
    repeat (20) @(posedge clk);
    add_mreq(2, MDC_OP_PDE, 0, 1'b1, 16'hffff);
    while (!(slot_valid && slot_op == 5'(MDC_OP_PDE))) begin
      @(negedge clk);
      if (++waited > 2000) $fatal(1, "PDE never reached the slot");
    end
    add_chunk(1'b0, 1'b0, 0, 6, 9, 2, id);
    repeat (30) @(posedge clk);
    add_mreq(2, MDC_OP_PDX, 0, 1'b1, 16'h0000);
    waited = 0;
    while (t_act < 0) begin
      @(negedge clk);
      if (slot_valid && slot_op == 5'(MDC_OP_PDX)) t_pdx = cyc;
      if (slot_valid && slot_op == 5'(MDC_OP_ACT) && slot_bank == 4'd6) t_act = cyc;
      if (++waited > 2000) $fatal(1, "ACT after PDX never reached the slot");
    end
    if (t_pdx < 0) $fatal(1, "ACT went out before the PDX");
    $display("case act_after_pdx: PDX at %0d, ACT at %0d, tXP %0d", t_pdx, t_act, t_xp);
    if (t_act - t_pdx != longint'(t_xp))
      $fatal(1, "ACT %0d cycles after PDX, expected tXP %0d", t_act - t_pdx, t_xp);
    wait_drain(4000, "read after the exit");
  endtask

  task automatic case_other_dir_act();
    int w;
    int id;
    longint turns;
    longint bound;
    longint waited;
    timing_random();
    t_ccdl  = imax(t_ccdl, 3);
    t_ccdmw = imax(t_ccdmw, t_ccdl);
    set_config(2, 40, 0, 40, 1, 0, 0, 0);
    do_reset();
    init_done = 1'b1;
    ins_rate  = 100;
    open_row(2, 10);

    // Reads, the write, then a long run of reads
    for (int k = 0; k < 8; k++) add_chunk(1'b0, 1'b0, 0, 2, 10, k, id);
    add_chunk(1'b1, 1'b0, 1, 9, 40, 5, w);
    for (int k = 0; k < 160; k++) add_chunk(1'b0, 1'b0, (k % 2) * 3, 2, 10, k % 64, id);

    // Stale queue state, the two-stage pick and two read gaps, with margin
    bound = 2 * t_ccdl + 24;

    while (!ins_time.exists(w)) @(posedge clk);
    turns = turn_count;
    while (last_act[9] == NEVER) begin
      @(posedge clk);
      if ((turn_count != turns) || sched_dir_write)
        $fatal(
            1,
            "write ACT to bank 9 held until the batch switch, %0d cycles after insertion",
            cyc - ins_time[w]
        );
      if (cyc - ins_time[w] > bound)
        $fatal(
            1,
            "write ACT to bank 9 not issued %0d cycles after insertion, bound %0d",
            cyc - ins_time[w],
            bound
        );
    end
    waited = last_act[9] - ins_time[w];

    wait_drain(20000, "other-direction ACT");
    $display("case other_dir_act: write ACT %0d cycles after insertion, bound %0d, tCCD_L %0d",
             waited, bound, t_ccdl);
  endtask

  // --------------------------------------------------------------------------
  // Read batch limit
  // --------------------------------------------------------------------------

  // Row-hit reads arrive faster than they drain and the write count stays
  // between WR_LO and WR_HI, so only BATCH_MAX can turn the read batch before
  // the reads run dry. Stale queue state lets a few more reads out.
  task automatic case_read_batch_limit();
    localparam int BATCH = 8;
    int w;
    int first;
    int last;
    int reads_before;
    timing_random();
    set_config(2, 40, 0, 40, 0, 0, BATCH, 0);
    do_reset();
    init_done = 1'b1;
    ins_rate  = 100;
    open_row(2, 10);

    add_chunk(1'b0, 1'b0, 0, 2, 10, 0, first);
    add_chunk(1'b1, 1'b0, 1, 9, 40, 5, w);
    for (int k = 1; k < 160; k++) add_chunk(1'b0, 1'b0, (k % 2) * 3, 2, 10, k % 64, last);
    wait_drain(20000, "read batch limit");

    reads_before = 0;
    for (int id = first; id <= last; id++)
      if ((id != w) && (issued_at[id] < issued_at[w])) reads_before++;
    if (reads_before > BATCH + 4)
      $fatal(1, "%0d reads issued ahead of the write, BATCH_MAX %0d", reads_before, BATCH);
    $display("case read_batch_limit: %0d reads ahead of the write, BATCH_MAX %0d", reads_before,
             BATCH);
  endtask

  // Writes past WR_HI wait until the read batch has reached BATCH_MIN, and
  // then turn it while row hits are still queued (section 11.3)
  task automatic case_wrhi_min();
    localparam int MIN = 16;
    localparam int READS = 48;
    int w;
    int id;
    int first;
    int last;
    int reads_before;
    longint first_write;
    timing_random();
    set_config(2, 40, 0, 2, 0, MIN, 0, 0);
    start_directed();
    open_row(2, 10);

    for (int k = 0; k < 4; k++) add_chunk(1'b0, 1'b0, 0, 2, 10, k, first);
    first = first - 3;
    for (int k = 0; k < 3; k++) add_chunk(1'b1, 1'b0, 1, 9, 40 + k, 5, w);
    w = w - 2;
    for (int k = 4; k < READS; k++) add_chunk(1'b0, 1'b0, (k % 2) * 3, 2, 10, k % 64, last);
    wait_drain(20000, "write-high turn");

    first_write = issued_at[w];
    for (id = w + 1; id <= w + 2; id++)
      if (issued_at[id] < first_write) first_write = issued_at[id];
    // The read that opened the row is the first of the batch
    reads_before = 1;
    for (id = first; id <= last; id++)
      if (((id < w) || (id > w + 2)) && (issued_at[id] < first_write)) reads_before++;
    $display(
        "case wrhi_min: %0d reads of the batch ahead of the first write, BATCH_MIN %0d, WR_HI 2",
        reads_before, MIN);
    if (reads_before < MIN)
      $fatal(1, "read batch turned after %0d reads, before BATCH_MIN %0d", reads_before, MIN);
    if (reads_before > MIN + 4)
      $fatal(1, "%0d reads ahead of the writes past WR_HI, BATCH_MIN %0d", reads_before, MIN);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg_ctrl = 32'd0;
    urgent_active = 1'b0;
    sched_hold = 1'b0;
    pif_rd_block = 1'b0;
    pwr_entry_drop = 1'b0;
    init_done = 1'b0;
    ins_valid = 1'b0;
    mreq_valid = 4'd0;
    for (int r = 0; r < NREQ; r++) last_grant_at[r] = 0;
    set_config(2, 40, 0, 40, 1, 0, 63, 0);

    case_mwr_stream();
    case_row_miss();
    case_read_behind_write_hit();
    case_read_on_write();
    case_starved_under_hits();
    case_stale_head();
    case_two_starved();
    case_urgent_vs_starved_write();
    case_urgent_row_miss();
    case_starved_read_write_train();
    case_stream(1'b0);
    case_stream(1'b1);
    case_reset_mid_traffic();
    case_random(3000, 1'b0);
    case_random(3000, 1'b1);
    case_other_dir_act();
    case_read_batch_limit();
    case_wrhi_min();
    case_entry_drop();
    case_act_after_pdx();

    if (served != inserted) $fatal(1, "served %0d of %0d chunks", served, inserted);
    $display("commands %0d, chunks %0d, maintenance grants %0d, turnarounds %0d", commands, served,
             mreq_granted, turn_count);
    $display("maintenance PREs dropped on a closed bank: %0d", pre_dropped);
    $display("missed first legal cycle: %0d of %0d opportunities (%0.3f%%)", missed, opportunities,
             (opportunities == 0) ? 0.0 : 100.0 * missed / opportunities);
    if (missed != 0) $fatal(1, "a ready head was left without a pick");
    $display("group spread: %0d column picks checked, %0d to another group", spread_checks,
             spread_far);
    if (spread_far == 0) $fatal(1, "the group spread check never saw a choice");
    $display("PASS tb_sched seed %0d", seed);
    $finish;
  end

endmodule
