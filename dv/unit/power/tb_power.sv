// ============================================================================
// tb_power.sv : power-state manager unit testbench
// ============================================================================

module tb_power;

  `include "mdc_defs.vh"
  `include "mdc_regmap.vh"

  localparam longint WATCHDOG = 2000000;
  localparam int GRANT_MAX_WAIT = 4;
  localparam int EXIT_BOUND = 12;
  localparam int T_RP = 3;
  localparam int DATA_CYCLES = 8;

  // Blocking causes of the race cases
  localparam int RACE_PORT = 0;
  localparam int RACE_URGENT = 1;
  localparam int RACE_LATENCY = 2;
  localparam int RACE_REFRESH = 3;
  localparam int RACE_INSERT = 4;
  localparam int RACE_SLOT = 5;

  // Slot sources
  localparam int SRC_NONE = 0;
  localparam int SRC_POWER = 1;
  localparam int SRC_REF = 2;
  localparam int SRC_CAL = 3;
  localparam int SRC_TRAFFIC = 4;

  // ==========================================================================
  // Clock, reset and cycle count
  // ==========================================================================

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  logic   cnt_rst_n = 1'b0;
  longint cyc = 0;
  int     seed;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG) $fatal(1, "watchdog: run passed %0d cycles", WATCHDOG);
  end

  function automatic void fail(string msg);
    $display("FAIL cycle %0d: %s", cyc, msg);
    $fatal(1, "%s", msg);
  endfunction

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic [31:0] cfg_ctrl;
  logic [31:0] cfg_pwr0;
  logic [31:0] cfg_pwr1;
  logic [31:0] cfg_ref0;
  logic [ 7:0] tset_txp;
  logic [ 7:0] tset_tcke;
  logic [ 7:0] tset_tsr;
  logic [11:0] tset_txsr;
  logic [ 5:0] tset_rdly;
  logic [ 3:0] tset_rwin;
  logic [ 5:0] tset_wdly;
  logic        init_done;
  logic        txq_empty;
  wire         ins_valid;
  wire         port_chunk_pend;
  logic        pif_idle;
  wire         urgent_active;
  wire         disp_rd_pend;
  wire  [ 1:0] urgency_port;
  logic [ 1:0] urgency_level;
  wire         ref_mreq_valid;
  logic        cal_mreq_valid;
  logic        cal_wake;
  logic        seq_busy;
  logic [15:0] sched_bank_open;
  logic        slot_pick_q;
  wire         slot_valid;
  logic [ 4:0] slot_op;
  wire         mreq_valid;
  wire  [ 4:0] mreq_op;
  wire  [ 3:0] mreq_bank;
  wire  [ 7:0] mreq_mra;
  wire  [ 7:0] mreq_mrop;
  wire         mreq_force;
  wire  [15:0] mreq_banks;
  wire         entry_drop;
  logic        pick_pwr;
  wire         ref_prep_req;
  wire  [ 7:0] ref_prep_win;
  logic        ref_prep_done;
  wire         pwr_hold;
  wire         pwr_active;
  wire         pwr_sr;
  wire  [ 1:0] st_pstate;

  mdc_power u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_ctrl       (cfg_ctrl),
      .cfg_pwr0       (cfg_pwr0),
      .cfg_pwr1       (cfg_pwr1),
      .cfg_ref0       (cfg_ref0),
      .tset_txp       (tset_txp),
      .tset_tcke      (tset_tcke),
      .tset_tsr       (tset_tsr),
      .tset_txsr      (tset_txsr),
      .tset_rdly      (tset_rdly),
      .tset_rwin      (tset_rwin),
      .tset_wdly      (tset_wdly),
      .init_done      (init_done),
      .txq_empty      (txq_empty),
      .ins_valid      (ins_valid),
      .port_chunk_pend(port_chunk_pend),
      .pif_idle       (pif_idle),
      .urgent_active  (urgent_active),
      .disp_rd_pend   (disp_rd_pend),
      .urgency_level  (urgency_port),
      .ref_mreq_valid (ref_mreq_valid),
      .cal_mreq_valid (cal_mreq_valid),
      .cal_wake       (cal_wake),
      .seq_busy       (seq_busy),
      .sched_bank_open(sched_bank_open),
      .slot_valid     (slot_valid),
      .slot_op        (slot_op),
      .slot_maint     (slot_maint),
      .slot_mreq      (slot_mreq),
      .mreq_valid     (mreq_valid),
      .mreq_op        (mreq_op),
      .mreq_bank      (mreq_bank),
      .mreq_mra       (mreq_mra),
      .mreq_mrop      (mreq_mrop),
      .mreq_force     (mreq_force),
      .mreq_banks     (mreq_banks),
      .entry_drop     (entry_drop),
      .ref_prep_req   (ref_prep_req),
      .ref_prep_win   (ref_prep_win),
      .ref_prep_done  (ref_prep_done),
      .pwr_hold       (pwr_hold),
      .pwr_active     (pwr_active),
      .pwr_sr         (pwr_sr),
      .st_pstate      (st_pstate)
  );

  // ==========================================================================
  // Environment controls
  // ==========================================================================

  bit            traffic_on;
  int            traffic_gap_min;
  int            traffic_gap_max;
  bit            traffic_stuck;
  bit            ref_on;
  bit            ref_pull;
  int            ref_interval;
  bit            cal_on;
  bit            seq_on;
  bit            urg_random;
  bit            stall_on;
  int            postpone;
  int            inject_req;
  int            race_req;
  int            race_kind;
  logic   [ 4:0] stall_op;
  logic   [ 1:0] urg_level_cmd;
  bit            urg_pend_cmd;

  // ==========================================================================
  // Slot, bank state and timing of the behavioral scheduler
  // ==========================================================================

  int            slot_src;
  longint        last_prea_cyc;
  longint        pde_cyc;
  longint        sre_cyc;
  longint        quiet_until;
  int            pwr_wait;
  logic   [31:0] rnd;

  // Channel power state as the device sees it, from the slot
  int            lp_state;

  always @(posedge clk) rnd <= $urandom;

  // The scheduler drops a power-state entry from the slot on the manager's
  // entry drop, and every unit then sees an empty slot
  assign slot_valid = slot_pick_q && !((slot_src == SRC_POWER) && entry_drop);

  // Slot broadcast: the manager sees its grant as its own command in the slot
  wire slot_maint = slot_valid && (slot_src != SRC_TRAFFIC);
  wire [1:0] slot_mreq = (slot_src == SRC_POWER) ? 2'(MDC_MREQ_POWER) :
      ((slot_src == SRC_CAL) ? 2'(MDC_MREQ_CALIB) : 2'(MDC_MREQ_REFRESH));

  wire slot_lp_enter = slot_valid && (slot_op == MDC_OP_PDE || slot_op == MDC_OP_SRE);
  wire slot_lp_exit = slot_valid && (slot_op == MDC_OP_PDX || slot_op == MDC_OP_SRX);
  wire lowpower = ((lp_state != 0) || slot_lp_enter) && !slot_lp_exit;
  wire slot_free = (cyc + 1 >= quiet_until);

  function automatic bit power_legal(logic [4:0] op);
    case (op)
      MDC_OP_PREA: return !lowpower;
      MDC_OP_PDE, MDC_OP_SRE:
      return !lowpower && (sched_bank_open == 16'd0) &&
          !(slot_valid && slot_op == MDC_OP_ACT) && (cyc + 1 >= last_prea_cyc + T_RP);
      MDC_OP_PDX: return (lp_state == 1) && (cyc + 1 >= pde_cyc + tset_tcke);
      MDC_OP_SRX: return (lp_state == 2) && (cyc + 1 >= sre_cyc + tset_tsr);
      default: return 1'b0;
    endcase
  endfunction

  // Refresh model state
  logic ref_req_model;
  int   ref_debt;
  int   ref_timer;
  int   prep_age;
  int   prep_delay;
  bit   ref_pick_prea;

  // Calibration and sequencer models
  int   cal_active_cnt;
  int   cal_hold_len;
  int   seq_active_cnt;
  int   seq_hold_len;
  bit   cal_zq_pick;

  // Traffic model
  logic port_pend_model;
  logic traffic_ins_q;
  int   inject_ack;
  int   txq_count;
  int   traffic_timer;
  int   burst_left;
  int   port_wait;
  int   data_busy;
  bit   traffic_pick;

  // Picks for the next slot
  logic pick_ref;
  logic pick_cal;
  logic pick_traffic;

  always @(*) begin
    pick_ref = 1'b0;
    pick_cal = 1'b0;
    pick_pwr = 1'b0;
    pick_traffic = 1'b0;
    if (rst_n && slot_free) begin
      if (ref_req_model && !lowpower && rnd[0]) pick_ref = 1'b1;
      else if (cal_mreq_valid && !lowpower && rnd[1]) pick_cal = 1'b1;
      else if (mreq_valid && power_legal(
              mreq_op
          ) && !(stall_on && !stall_cut && (mreq_op == stall_op)) &&
              (rnd[3:2] != 0 || pwr_wait >= GRANT_MAX_WAIT))
        pick_pwr = 1'b1;
      else if (txq_count > 0 && !pwr_hold && !lowpower && !traffic_stuck && rnd[4])
        pick_traffic = 1'b1;
    end
  end

  // ==========================================================================
  // Environment state
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_pick_q <= 1'b0;
      slot_op <= MDC_OP_NOP;
      slot_src <= SRC_NONE;
      sched_bank_open <= 16'd0;
      last_prea_cyc <= 0;
      pde_cyc <= 0;
      sre_cyc <= 0;
      quiet_until <= 0;
      lp_state <= 0;
      pwr_wait <= 0;
    end else begin
      slot_pick_q <= 1'b0;
      slot_op <= MDC_OP_NOP;
      slot_src <= SRC_NONE;
      pwr_wait <= (mreq_valid && !pick_pwr && power_legal(mreq_op)) ? pwr_wait + 1 : 0;

      // Bank table and device power state from the slot
      if (slot_valid) begin
        case (slot_op)
          MDC_OP_ACT: sched_bank_open[rnd[11:8]] <= 1'b1;
          MDC_OP_PREA, MDC_OP_REFAB, MDC_OP_SRE: sched_bank_open <= 16'd0;
          default: ;
        endcase
        if (slot_op == MDC_OP_PDE) lp_state <= 1;
        if (slot_op == MDC_OP_SRE) lp_state <= 2;
        if (slot_op == MDC_OP_PDX || slot_op == MDC_OP_SRX) lp_state <= 0;
      end

      if (pick_pwr) begin
        slot_pick_q <= 1'b1;
        slot_op <= mreq_op;
        slot_src <= SRC_POWER;
        if (mreq_op == MDC_OP_PREA) last_prea_cyc <= cyc + 1;
        if (mreq_op == MDC_OP_PDE) pde_cyc <= cyc + 1;
        if (mreq_op == MDC_OP_SRE) sre_cyc <= cyc + 1;
        if (mreq_op == MDC_OP_PDX) quiet_until <= cyc + 1 + tset_txp;
        if (mreq_op == MDC_OP_SRX) quiet_until <= cyc + 1 + tset_txsr;
      end else if (pick_ref) begin
        slot_pick_q <= 1'b1;
        slot_src <= SRC_REF;
        slot_op <= (sched_bank_open != 0) ? MDC_OP_PREA : MDC_OP_REFAB;
        if (sched_bank_open != 0) last_prea_cyc <= cyc + 1;
      end else if (pick_cal) begin
        slot_pick_q <= 1'b1;
        slot_src <= SRC_CAL;
        slot_op <= MDC_OP_ZQS;
      end else if (pick_traffic) begin
        slot_pick_q <= 1'b1;
        slot_src <= SRC_TRAFFIC;
        slot_op <= (sched_bank_open != 0 && rnd[5]) ? MDC_OP_RD : MDC_OP_ACT;
      end
    end
  end

  // Refresh: debt, requests and headroom handshake
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_debt <= 0;
      ref_timer <= 0;
      ref_req_model <= 1'b0;
      ref_prep_done <= 1'b0;
      prep_age <= 0;
      prep_delay <= 1;
    end else begin
      if (slot_valid && slot_op == MDC_OP_SRX) begin
        ref_debt  <= 0;
        ref_timer <= 0;
      end else if (lp_state == 2 || (slot_valid && slot_op == MDC_OP_SRE)) begin
        ref_timer <= 0;
      end else if (ref_on && ref_timer + 1 >= ref_interval) begin
        ref_timer <= 0;
        ref_debt <= ref_debt + 1 - ((slot_valid && slot_src == SRC_REF &&
                                     slot_op == MDC_OP_REFAB) ? 1 : 0);
      end else begin
        ref_timer <= ref_timer + 1;
        if (slot_valid && slot_src == SRC_REF && slot_op == MDC_OP_REFAB) ref_debt <= ref_debt - 1;
      end

      // The engine pays while the debt plus the window exceeds POSTPONE, and
      // otherwise asks only for refreshes that have fallen due.
      if (pick_ref && sched_bank_open == 0) ref_req_model <= 1'b0;
      else if (lp_state == 2) ref_req_model <= 1'b0;
      else if (ref_prep_req)
        ref_req_model <= !ref_prep_done && (ref_debt + ref_prep_win > postpone) &&
          !(slot_valid && slot_src == SRC_REF && slot_op == MDC_OP_REFAB);
      else
        ref_req_model <= ((ref_debt > 0) || (ref_pull && ref_debt > -1)) &&
          !(slot_valid && slot_src == SRC_REF && slot_op == MDC_OP_REFAB);

      if (!ref_prep_req) begin
        ref_prep_done <= 1'b0;
        prep_age <= 0;
        prep_delay <= 1 + ($urandom % 6);
      end else begin
        prep_age <= prep_age + 1;
        if (!ref_req_model && !(slot_valid && slot_src == SRC_REF) && prep_age >= prep_delay &&
            (ref_debt + ref_prep_win <= postpone || lp_state == 2))
          ref_prep_done <= 1'b1;
      end
    end
  end

  // Calibration and sequencer requests that need the channel
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_mreq_valid <= 1'b0;
      cal_wake <= 1'b0;
      seq_busy <= 1'b0;
      cal_active_cnt <= 0;
      cal_hold_len <= 0;
      seq_active_cnt <= 0;
      seq_hold_len <= 0;
    end else begin
      if (pick_cal) cal_mreq_valid <= 1'b0;
      else if (cal_on && !pwr_sr && !cal_mreq_valid && ($urandom % 6000) == 0)
        cal_mreq_valid <= 1'b1;

      if (!cal_wake) begin
        cal_active_cnt <= 0;
        if (cal_on && ($urandom % 7000) == 0) begin
          cal_wake <= 1'b1;
          cal_hold_len <= 5 + ($urandom % 40);
        end
      end else begin
        cal_active_cnt <= pwr_active ? cal_active_cnt + 1 : 0;
        if (cal_active_cnt >= cal_hold_len) cal_wake <= 1'b0;
      end

      if (!seq_busy) begin
        seq_active_cnt <= 0;
        if (seq_on && ($urandom % 9000) == 0) begin
          seq_busy <= 1'b1;
          seq_hold_len <= 5 + ($urandom % 60);
        end
      end else begin
        seq_active_cnt <= pwr_active ? seq_active_cnt + 1 : 0;
        if (seq_active_cnt >= seq_hold_len) seq_busy <= 1'b0;
      end
    end
  end

  // Traffic: chunks wait at a port, are inserted and are served
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txq_count <= 0;
      traffic_timer <= 200;
      burst_left <= 0;
      port_wait <= 0;
      port_pend_model <= 1'b0;
      traffic_ins_q <= 1'b0;
      data_busy <= 0;
      inject_ack <= 0;
    end else begin
      traffic_ins_q <= 1'b0;
      if (pick_traffic && rnd[5] && sched_bank_open != 0) begin
        txq_count <= txq_count - 1 + (ins_valid ? 1 : 0);
      end else if (ins_valid) begin
        txq_count <= txq_count + 1;
      end
      if (slot_valid && slot_src == SRC_TRAFFIC && slot_op == MDC_OP_RD) data_busy <= DATA_CYCLES;
      else if (data_busy > 0) data_busy <= data_busy - 1;

      if (port_pend_model) begin
        if (port_wait == 0) begin
          port_pend_model <= 1'b0;
          traffic_ins_q   <= 1'b1;
        end else begin
          port_wait <= port_wait - 1;
        end
      end else if (burst_left > 0) begin
        if (($urandom % 3) == 0) begin
          // Half of the chunks reach the queue with no cycle seen at a port
          if (rnd[20]) begin
            traffic_ins_q <= 1'b1;
          end else begin
            port_pend_model <= 1'b1;
            port_wait <= $urandom % 3;
          end
          burst_left <= burst_left - 1;
        end
      end else if (inject_req != inject_ack) begin
        burst_left <= inject_req - inject_ack;
        inject_ack <= inject_req;
      end else if (traffic_on) begin
        if (traffic_timer == 0) begin
          burst_left <= 1 + ($urandom % 12);
          traffic_timer <= traffic_gap_min + ($urandom % (traffic_gap_max - traffic_gap_min + 1));
        end else begin
          traffic_timer <= traffic_timer - 1;
        end
      end
    end
  end

  assign txq_empty = (txq_count == 0);
  assign pif_idle  = !slot_valid && (data_busy == 0);

  // Display urgency wanders, or follows the test sequence
  logic [1:0] urg_level_q;
  logic       urg_pend_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      urg_level_q <= 2'd0;
      urg_pend_q  <= 1'b0;
    end else if (urg_random) begin
      if (($urandom % 400) == 0) urg_level_q <= 2'($urandom);
      if (($urandom % 300) == 0) urg_pend_q <= !urg_pend_q;
    end else begin
      urg_level_q <= urg_level_cmd;
      urg_pend_q  <= urg_pend_cmd;
    end
  end

  // Race driver: the blocking cause and the grant come in the same cycle
  int race_ack;
  logic stall_cut;
  logic race_ins;
  int race_urg;
  logic race_armed;
  logic race_pend;
  logic race_ref;
  logic race_slot_q;
  longint race_cyc;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      race_ack <= 0;
      stall_cut <= 1'b0;
      race_ins <= 1'b0;
      race_urg <= 0;
      race_armed <= 1'b0;
      race_pend <= 1'b0;
      race_ref <= 1'b0;
      race_slot_q <= 1'b0;
      race_cyc <= 0;
    end else begin
      race_ins <= 1'b0;
      race_slot_q <= 1'b0;
      // Urgency rise in the slot cycle of the grant
      if (race_slot_q) race_urg <= 2;
      if (race_req != race_ack) begin
        race_armed <= mreq_valid && (mreq_op == stall_op);
        race_ack <= race_req;
        race_cyc <= cyc + 1;
        stall_cut <= 1'b1;
        race_ins <= (race_kind == RACE_INSERT);
        race_urg <= (race_kind == RACE_URGENT) ? 1 : (race_kind == RACE_LATENCY) ? 2 : 0;
        race_pend <= (race_kind == RACE_PORT);
        race_ref <= (race_kind == RACE_REFRESH);
        race_slot_q <= (race_kind == RACE_SLOT);
      end else if (!stall_on) begin
        stall_cut <= 1'b0;
        race_urg  <= 0;
        race_pend <= 1'b0;
        race_ref  <= 1'b0;
      end
    end
  end

  assign ins_valid = traffic_ins_q || race_ins;
  assign port_chunk_pend = port_pend_model || race_pend;
  assign ref_mreq_valid = ref_req_model || race_ref;
  // The manager registers the port's level, as the top level does for
  // urgent_active, so a race level is put on the port one cycle ahead: in the
  // cycle before the race cycle, or in the grant cycle of the slot race.
  wire race_pending = (race_req != race_ack);
  assign urgency_port = (race_pending && race_kind == RACE_URGENT) ? 2'd3 :
      (race_pending && race_kind == RACE_LATENCY) ? 2'd2 : race_slot_q ? 2'd2 :
      (race_urg == 1) ? 2'd3 : (race_urg == 2) ? 2'd2 : urg_level_q;

  // Level as the manager sees it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) urgency_level <= 2'd0;
    else urgency_level <= urgency_port;
  end
  assign disp_rd_pend = (race_urg == 1) || urg_pend_q;

  assign urgent_active = (urgency_level >= 2'd2);

  // ==========================================================================
  // Reference model of the power-state rules
  // ==========================================================================

  int     model_idle;
  int     model_pstate;
  longint wake_deadline;
  int     n_pde;
  int     n_sre;
  int     n_pdx;
  int     n_srx;
  int     n_pd_sr;
  int     n_prea;

  function automatic int lat_allowed(int level);
    return (cfg_pwr1 >> (8 * level)) & 8'hFF;
  endfunction

  function automatic bit lat_ok(int wake, int level);
    int allowed;
    allowed = lat_allowed(level);
    return (allowed == 8'hFF) || (wake <= 16 * allowed);
  endfunction

  // Wake latency charged to an urgent display read: the exit command comes
  // by max(tENTER + 4, 10) after the AR handshake, the first command tWAIT
  // after it, and never before 14 cycles.
  function automatic int wake_charge(int enter, int exit_wait);
    int exit_by;
    exit_by = (enter + 4 > 10) ? enter + 4 : 10;
    return (exit_by + exit_wait > 14) ? exit_by + exit_wait : 14;
  endfunction

  function automatic int pd_wake();
    return wake_charge(int'(tset_tcke), int'(tset_txp));
  endfunction

  function automatic int sr_wake();
    return wake_charge(int'(tset_tsr), int'(tset_txsr));
  endfunction

  wire pd_enable_m = cfg_ctrl[CTRL_PD_EN];
  wire sr_enable_m = cfg_ctrl[CTRL_SR_EN];
  int  pd_idle_m;
  int  sr_idle_m;
  assign pd_idle_m = cfg_pwr0[15:0];
  assign sr_idle_m = cfg_pwr0[31:16];

  // Idle as the specification defines it. Only traffic, its data in flight,
  // a handshake, a switch and reset state restart the idle time.
  wire  model_work = (txq_count != 0) || ins_valid || port_chunk_pend;

  // The manager sees the insert strobe, the port-side work term and the
  // urgent display read one cycle late, and every other cause in the cycle
  // it appears.
  logic ins_seen_q;
  logic port_seen_q;
  logic urgent_seen_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ins_seen_q    <= 1'b0;
      port_seen_q   <= 1'b0;
      urgent_seen_q <= 1'b0;
    end else begin
      ins_seen_q    <= ins_valid;
      port_seen_q   <= port_chunk_pend;
      urgent_seen_q <= urgent_active && disp_rd_pend;
    end
  end
  wire model_work_seen = (txq_count != 0) || ins_seen_q || port_seen_q;
  longint entry_grant_cyc;
  // A traffic RD restarts it for RDLY + RWIN + 1 cycles after its slot cycle
  int model_data_q;
  wire model_flight = (slot_valid && slot_src == SRC_TRAFFIC) || (model_data_q > 0);
  wire model_idle_now = !model_work && !model_flight && !cal_wake && !seq_busy && init_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) model_data_q <= 0;
    else if (slot_valid && slot_src == SRC_TRAFFIC && slot_op == MDC_OP_RD &&
             int'(tset_rdly) + int'(tset_rwin) + 1 > model_data_q - 1)
      model_data_q <= int'(tset_rdly) + int'(tset_rwin) + 1;
    else if (model_data_q > 0) model_data_q <= model_data_q - 1;
  end

  // Last traffic command and the maintenance commands since it
  longint last_traffic_cyc;
  int     maint_since;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_traffic_cyc <= 0;
      maint_since <= 0;
    end else if (slot_valid && slot_src == SRC_TRAFFIC) begin
      last_traffic_cyc <= cyc;
      maint_since <= 0;
    end else if (slot_valid && (slot_src == SRC_REF || slot_src == SRC_CAL ||
                                (slot_src == SRC_POWER && slot_op == MDC_OP_PDX))) begin
      maint_since <= maint_since + 1;
    end
  end
  wire wake_cause_pd = model_work || ref_mreq_valid || cal_mreq_valid || cal_wake || seq_busy;
  wire wake_cause_sr = model_work || cal_wake || seq_busy;

  // An exit cause seen from the entry command's slot cycle on. The race
  // driver can raise the port-side term for a few cycles without a chunk
  // behind it, so the exit may come after the cause has gone.
  logic lp_cause_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) lp_cause_q <= 1'b0;
    else if (slot_lp_exit) lp_cause_q <= 1'b0;
    else if (slot_lp_enter) lp_cause_q <= (slot_op == MDC_OP_PDE) ? wake_cause_pd : wake_cause_sr;
    else if ((model_pstate == 1 && wake_cause_pd) || (model_pstate == 2 && wake_cause_sr))
      lp_cause_q <= 1'b1;
  end
  wire exit_cause_pd = wake_cause_pd || lp_cause_q;
  wire exit_cause_sr = wake_cause_sr || lp_cause_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_idle <= 0;
      model_pstate <= 0;
      wake_deadline <= 0;
      entry_grant_cyc <= -1;
      if (!cnt_rst_n) n_pde <= 0;
      if (!cnt_rst_n) n_sre <= 0;
      if (!cnt_rst_n) n_pdx <= 0;
      if (!cnt_rst_n) n_srx <= 0;
      if (!cnt_rst_n) n_pd_sr <= 0;
      if (!cnt_rst_n) n_prea <= 0;
    end else begin
      model_idle <= model_idle_now ? model_idle + 1 : 0;

      // Checks on each grant of the manager
      if (pick_pwr) begin
        case (mreq_op)
          MDC_OP_PREA, MDC_OP_PDE, MDC_OP_SRE: begin
            if (model_work_seen)
              fail("power-state entry step granted with queued or arriving work");
            if (ref_mreq_valid)
              fail("power-state entry step granted while a refresh request was pending");
            entry_grant_cyc <= cyc;
            if (urgent_seen_q)
              fail("power-state entry step granted with an urgent display read pending");
            if (model_pstate != 0) fail("power-state entry step inside a power state");
            if (cal_wake || seq_busy || cal_mreq_valid)
              fail("entry step during a handshake or switch");
          end
          default: ;
        endcase
        if (mreq_op == MDC_OP_PREA) n_prea <= n_prea + 1;
        if (mreq_op == MDC_OP_PDE) begin
          if (!pd_enable_m) fail("PDE with CTRL.PD_EN clear");
          if (model_idle < pd_idle_m)
            fail($sformatf("PDE after %0d idle cycles, PD_IDLE %0d", model_idle, pd_idle_m));
          if (!lat_ok(pd_wake(), urgency_level))
            fail($sformatf("PDE with wake latency %0d over the limit of level %0d", pd_wake(),
                           urgency_level));
          n_pde <= n_pde + 1;
        end
        if (mreq_op == MDC_OP_SRE) begin
          if (!sr_enable_m) fail("SRE with CTRL.SR_EN clear");
          if (model_idle < sr_idle_m)
            fail($sformatf("SRE after %0d idle cycles, SR_IDLE %0d", model_idle, sr_idle_m));
          if (!lat_ok(sr_wake(), urgency_level))
            fail($sformatf("SRE with wake latency %0d over the limit of level %0d", sr_wake(),
                           urgency_level));
          if (ref_debt > 0) fail($sformatf("SRE with refresh debt %0d", ref_debt));
          n_sre <= n_sre + 1;
        end
        if (mreq_op == MDC_OP_PDX) begin
          if (model_pstate != 1) fail("PDX outside power-down");
          if (!exit_cause_pd && !(sr_enable_m && model_idle >= sr_idle_m))
            fail("PDX with neither a wake cause nor a self-refresh entry due");
          n_pdx <= n_pdx + 1;
          if (!exit_cause_pd) n_pd_sr <= n_pd_sr + 1;
        end
        if (mreq_op == MDC_OP_SRX) begin
          if (model_pstate != 2) fail("SRX outside self-refresh");
          if (!exit_cause_sr) fail("SRX without a wake cause");
          n_srx <= n_srx + 1;
        end
      end

      // Power state reported from the entry cycle to the exit cycle
      if (slot_valid && slot_op == MDC_OP_PDE) model_pstate <= 1;
      else if (slot_valid && slot_op == MDC_OP_SRE) model_pstate <= 2;
      else if (slot_valid && (slot_op == MDC_OP_PDX || slot_op == MDC_OP_SRX)) model_pstate <= 0;

      // Wake within the exit bound
      if ((model_pstate == 1 && wake_cause_pd) || (model_pstate == 2 && wake_cause_sr)) begin
        if (wake_deadline == 0) begin
          longint legal_at;
          legal_at = (model_pstate == 1) ? pde_cyc + tset_tcke : sre_cyc + tset_tsr;
          wake_deadline <= ((legal_at > cyc) ? legal_at : cyc) + EXIT_BOUND;
        end else if (cyc > wake_deadline) begin
          fail("no exit from the power state within the bound after a wake cause");
        end
      end
      if (slot_valid && (slot_op == MDC_OP_PDX || slot_op == MDC_OP_SRX)) wake_deadline <= 0;
    end
  end

  // Reported state and traffic hold
  always @(negedge clk) begin
    if (rst_n) begin
      int expect_state;
      expect_state = model_pstate;
      if (slot_valid && slot_op == MDC_OP_PDE) expect_state = 1;
      if (slot_valid && slot_op == MDC_OP_SRE) expect_state = 2;
      if (st_pstate != 2'(expect_state))
        fail($sformatf("st_pstate %0d, expected %0d", st_pstate, expect_state));
      if (expect_state != 0 && !slot_lp_exit && !pwr_hold)
        fail("traffic not held inside a power state");
      if (slot_valid && slot_src == SRC_TRAFFIC && lp_state != 0)
        fail("testbench issued traffic in a power state");
      if ((slot_pick_q && !slot_valid) != drop_expect)
        fail($sformatf(
             "entry command %0d %s in the slot at urgency level %0d",
             slot_op,
             drop_expect ? "not dropped" : "dropped",
             urgency_level
             ));
    end
  end

  // An entry command in the slot is dropped when the urgency level of its
  // slot cycle forbids the entry. The PREA of a self-refresh entry is the
  // one made while the headroom request is up.
  wire slot_entry = slot_pick_q && (slot_src == SRC_POWER) &&
      (slot_op == MDC_OP_PREA || slot_op == MDC_OP_PDE || slot_op == MDC_OP_SRE);
  wire slot_entry_sr = (slot_op == MDC_OP_SRE) || ((slot_op == MDC_OP_PREA) && ref_prep_req);
  wire drop_expect = slot_entry && !lat_ok(slot_entry_sr ? sr_wake() : pd_wake(), urgency_level);
  int n_drop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      if (!cnt_rst_n) n_drop <= 0;
    end else if (slot_pick_q && !slot_valid) begin
      n_drop <= n_drop + 1;
    end
  end

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  task automatic set_config(bit pd_en, bit sr_en, int pd_idle, int sr_idle, logic [31:0] pwr1);
    cfg_ctrl = 32'd0;
    cfg_ctrl[CTRL_PD_EN] = pd_en;
    cfg_ctrl[CTRL_SR_EN] = sr_en;
    cfg_pwr0 = {16'(sr_idle), 16'(pd_idle)};
    cfg_pwr1 = pwr1;
  endtask

  task automatic quiet_env();
    traffic_on = 1'b0;
    traffic_stuck = 1'b0;
    ref_on = 1'b0;
    ref_pull = 1'b0;
    cal_on = 1'b0;
    seq_on = 1'b0;
    urg_random = 1'b0;
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic inject_chunk();
    @(negedge clk);
    inject_req++;
  endtask

  task automatic wait_active(int limit);
    int n;
    n = 0;
    while (model_pstate != 0 || txq_count != 0) begin
      @(posedge clk);
      n++;
      if (n > limit) fail("channel did not return to active and drain");
    end
  endtask

  // Idle entry and exit order
  task automatic test_pd_order();
    int pde0;
    int pdx0;
    longint t0;
    $display("TEST pd_order");
    quiet_env();
    set_config(1, 0, 40, 0, 32'hFFFF_FFFF);
    // Leave a bank open so that the entry needs its PREA
    @(negedge clk);
    inject_req += 3;
    wait_cycles(10);
    wait_active(2000);
    pde0 = n_pde;
    pdx0 = n_pdx;
    t0   = cyc;
    while (n_pde == pde0) begin
      @(posedge clk);
      if (cyc - t0 > 400) fail("no power-down entry after PD_IDLE");
    end
    if (cyc - t0 < 40) fail("power-down entered before PD_IDLE");
    wait_cycles(30);
    if (model_pstate != 1) fail("power-down not held while idle");
    inject_chunk();
    while (n_pdx == pdx0) begin
      @(posedge clk);
      if (cyc - t0 > 2000) fail("no power-down exit after a request");
    end
    wait_active(500);
  endtask

  // Self-refresh reached through power-down
  task automatic test_sr_via_pd();
    int sre0;
    int srx0;
    longint t0;
    $display("TEST sr_via_pd");
    quiet_env();
    ref_on = 1'b1;
    ref_interval = 2000;
    postpone = 4;
    cfg_ref0 = 32'(postpone);
    set_config(1, 1, 30, 700, 32'hFFFF_FFFF);
    sre0 = n_sre;
    srx0 = n_srx;
    t0   = cyc;
    while (n_sre == sre0) begin
      @(posedge clk);
      if (cyc - t0 > 20000) fail("no self-refresh entry");
    end
    if (n_pd_sr == 0) fail("self-refresh not reached through power-down");
    wait_cycles(300);
    inject_chunk();
    while (n_srx == srx0) begin
      @(posedge clk);
      if (cyc - t0 > 40000) fail("no self-refresh exit");
    end
    wait_active(2000);
  endtask

  // Refreshes fall due far inside SR_IDLE. Each one takes the channel out of
  // power-down, and it goes back at once after the REFAB with its idle time
  // still running. SR_LATE is the entry bound of this testbench, in which a
  // refresh has no tRFCab: data, a power-down exit, three refreshes with their
  // grant waits, the headroom handshake and the request registers.
  localparam int SR_LATE = DATA_CYCLES + 2 + 10 + 6 + 3 * (GRANT_MAX_WAIT + 8) + 6 + 16;
  localparam int PD_AGAIN = 16;

  task automatic test_refresh_in_pd();
    int intervals[2] = '{150, 60};
    $display("TEST refresh_in_pd");
    foreach (intervals[i]) begin
      int sre0;
      int pdx0;
      int pd_sr0;
      int refs;
      longint ref_at;
      quiet_env();
      tset_tcke = 8'd4;
      tset_txp  = 8'd6;
      ref_on = 1'b1;
      ref_interval = intervals[i];
      postpone = 4;
      cfg_ref0 = 32'(postpone);
      set_config(1, 1, 30, 700, 32'hFFFF_FFFF);
      open_a_bank();
      while (model_flight || txq_count != 0) @(posedge clk);
      sre0   = n_sre;
      pdx0   = n_pdx;
      pd_sr0 = n_pd_sr;
      refs   = 0;
      ref_at = -1;
      while (n_sre == sre0) begin
        @(posedge clk);
        if (slot_valid && slot_src == SRC_REF && slot_op == MDC_OP_REFAB) begin
          refs++;
          // Power-down follows at once only where the idle time has reached PD_IDLE
          ref_at = (model_idle >= pd_idle_m) ? cyc : -1;
        end
        if (slot_valid && slot_src == SRC_POWER && slot_op == MDC_OP_PDE && ref_at >= 0) begin
          if (cyc - ref_at > PD_AGAIN)
            fail($sformatf("PDE %0d cycles after a refresh in idle time, at most %0d expected",
                           cyc - ref_at, PD_AGAIN));
          ref_at = -1;
        end
        if (cyc - last_traffic_cyc > 700 + SR_LATE)
          fail($sformatf("no SRE within SR_IDLE + %0d cycles of the last traffic command, interval %0d",
                         SR_LATE, intervals[i]));
      end
      if (cyc - last_traffic_cyc < 700) fail("SRE before SR_IDLE");
      if (refs < 700 / intervals[i] - 1)
        fail($sformatf("%0d refreshes before SRE at an interval of %0d", refs, intervals[i]));
      if ((n_pdx - pdx0) - (n_pd_sr - pd_sr0) < 2)
        fail("power-down was not left for a refresh before self-refresh");
      $display("RESULT refresh_in_pd interval %0d: SRE %0d cycles after the last traffic command, %0d refreshes and %0d power-down exits for them before it",
               intervals[i], cyc - last_traffic_cyc, refs, (n_pdx - pdx0) - (n_pd_sr - pd_sr0));
      wait_cycles(100);
      inject_chunk();
      wait_active(3000);
    end
  endtask

  // No entry while work is queued
  task automatic test_queued_work();
    int pde0;
    int sre0;
    $display("TEST queued_work");
    quiet_env();
    set_config(1, 1, 20, 60, 32'hFFFF_FFFF);
    wait_active(2000);
    traffic_stuck = 1'b1;
    inject_chunk();
    while (txq_count == 0) @(posedge clk);
    wait_cycles(40);
    pde0 = n_pde;
    sre0 = n_sre;
    wait_cycles(2000);
    if (n_pde != pde0 || n_sre != sre0) fail("power-state entry with a queued request");
    traffic_stuck = 1'b0;
    wait_active(500);
  endtask

  // An urgent display read pending when self-refresh would be entered
  task automatic test_urgent_at_sre();
    int sre0;
    longint t0;
    $display("TEST urgent_at_sre");
    quiet_env();
    set_config(0, 1, 0, 200, 32'hFFFF_FFFF);
    wait_active(2000);
    sre0 = n_sre;
    // Pending from before the idle time runs out
    @(posedge clk);
    urg_level_cmd = 2'd3;
    urg_pend_cmd  = 1'b1;
    wait_cycles(1500);
    if (n_sre != sre0) fail("self-refresh entered with an urgent display read pending");
    // Urgency ends, then the entry is made
    urg_level_cmd = 2'd0;
    wait_cycles(1);
    t0 = cyc;
    while (n_sre == sre0) begin
      @(posedge clk);
      if (cyc - t0 > 500) fail("no self-refresh once the urgent read was served");
    end
    urg_pend_cmd = 1'b0;
    inject_chunk();
    wait_active(2000);
    // Urgent read arriving while the entry is under way (refresh headroom)
    ref_on = 1'b1;
    ref_interval = 400;
    postpone = 6;
    cfg_ref0 = 32'(postpone);
    sre0 = n_sre;
    t0 = cyc;
    while (!ref_prep_req) begin
      @(posedge clk);
      if (cyc - t0 > 3000) fail("self-refresh entry never started");
    end
    urg_level_cmd = 2'd2;
    urg_pend_cmd  = 1'b1;
    wait_cycles(800);
    if (n_sre != sre0) fail("self-refresh entry completed with an urgent read pending");
    urg_pend_cmd = 1'b0;
    t0 = cyc;
    while (n_sre == sre0) begin
      @(posedge clk);
      if (cyc - t0 > 1500) fail("no self-refresh after the urgent read");
    end
    urg_level_cmd = 2'd0;
    inject_chunk();
    wait_active(3000);
  endtask

  // Wake latencies of 26 cycles for power-down and 324 for self-refresh
  task automatic set_wake_times();
    tset_tcke = 8'd10;
    tset_txp  = 8'd12;
    tset_tsr  = 8'd20;
    tset_txsr = 12'd300;
  endtask

  // Wake latency against PWR1 at each urgency level
  task automatic test_wake_latency();
    int pde0;
    int sre0;
    $display("TEST wake_latency");
    quiet_env();
    set_wake_times();
    // Level 0 no limit, level 1 allows only power-down, level 2 and 3 nothing
    set_config(1, 1, 30, 100, {8'd1, 8'd1, 8'd2, 8'hFF});
    urg_pend_cmd  = 1'b0;
    urg_level_cmd = 2'd2;
    wait_active(2000);
    pde0 = n_pde;
    sre0 = n_sre;
    wait_cycles(1000);
    if (n_pde != pde0 || n_sre != sre0) fail("power state entered over the allowed wake latency");
    urg_level_cmd = 2'd1;
    wait_cycles(1000);
    if (n_pde == pde0) fail("power-down not entered at a level that allows it");
    if (n_sre != sre0) fail("self-refresh entered at a level that allows only power-down");
    urg_level_cmd = 2'd0;
    wait_cycles(1000);
    if (n_sre == sre0) fail("self-refresh not entered at a level without a limit");
    inject_chunk();
    wait_active(2000);
  endtask

  // Wake latency one cycle over the limit of PWR1, then exactly at it
  typedef struct {
    bit self_refresh;
    int enter_over;
    int wait_over;
    int lat_over;
    int enter_at;
    int wait_at;
    int lat_at;
  } wake_case_t;

  // Each state in the tENTER + 4 term, in the term of 10, across the step
  // between them (tENTER of 6 and 7), and on the floor of 14. The floor lies
  // between 0 and 16, so it is checked from LAT 0 to LAT 1.
  localparam int WAKE_CASES = 8;
  function automatic wake_case_t wake_case(int i);
    case (i)
      0:       return '{1'b0, 10, 19, 2, 10, 18, 2};
      1:       return '{1'b0, 3, 23, 2, 3, 22, 2};
      2:       return '{1'b0, 7, 6, 1, 6, 6, 1};
      3:       return '{1'b0, 2, 2, 0, 2, 2, 1};
      4:       return '{1'b1, 20, 297, 20, 20, 296, 20};
      5:       return '{1'b1, 3, 55, 4, 3, 54, 4};
      6:       return '{1'b1, 7, 22, 2, 6, 22, 2};
      default: return '{1'b1, 2, 2, 0, 2, 2, 1};
    endcase
  endfunction

  task automatic set_wake_case(bit self_refresh, int enter, int exit_wait, int lat);
    if (self_refresh) begin
      tset_tsr  = 8'(enter);
      tset_txsr = 12'(exit_wait);
    end else begin
      tset_tcke = 8'(enter);
      tset_txp  = 8'(exit_wait);
    end
    cfg_pwr1 = {8'hFF, 8'hFF, 8'(lat), 8'hFF};
  endtask

  // The registered latencies of the manager against the model
  task automatic check_wake_regs();
    wait_cycles(4);
    if (int'(u_dut.pwr_pd_lat_q) != pd_wake() || int'(u_dut.pwr_sr_lat_q) != sr_wake())
      fail($sformatf("wake latencies %0d and %0d registered, %0d and %0d expected", u_dut.pwr_pd_lat_q,
                     u_dut.pwr_sr_lat_q, pd_wake(), sr_wake()));
  endtask

  task automatic test_wake_boundary();
    $display("TEST wake_boundary");
    for (int i = 0; i < WAKE_CASES; i++) begin
      wake_case_t c = wake_case(i);
      string      what = c.self_refresh ? "self-refresh" : "power-down";
      int         wake;
      int         n0;
      longint     t0;
      quiet_env();
      set_wake_times();
      if (c.self_refresh) set_config(0, 1, 0, 100, cfg_pwr1);
      else set_config(1, 0, 30, 0, cfg_pwr1);
      urg_level_cmd = 2'd1;
      set_wake_case(c.self_refresh, c.enter_over, c.wait_over, c.lat_over);
      wait_active(3000);
      check_wake_regs();
      wake = c.self_refresh ? sr_wake() : pd_wake();
      if (c.lat_over != 0 && wake != 16 * c.lat_over + 1)
        fail($sformatf("case %0d: wake latency %0d is not one over %0d", i, wake, 16 * c.lat_over));
      n0 = c.self_refresh ? n_sre : n_pde;
      wait_cycles(600);
      if ((c.self_refresh ? n_sre : n_pde) != n0)
        fail($sformatf("%s entered with wake latency %0d over the limit of %0d", what, wake, 16 * c.lat_over));
      $display("RESULT wake_boundary case %0d %s: wake latency %0d refused at LAT %0d", i, what, wake,
               c.lat_over);

      set_wake_case(c.self_refresh, c.enter_at, c.wait_at, c.lat_at);
      check_wake_regs();
      wake = c.self_refresh ? sr_wake() : pd_wake();
      if (c.lat_over != 0 && wake != 16 * c.lat_at)
        fail($sformatf("case %0d: wake latency %0d is not at %0d", i, wake, 16 * c.lat_at));
      t0 = cyc;
      while ((c.self_refresh ? n_sre : n_pde) == n0) begin
        @(posedge clk);
        if (cyc - t0 > 600)
          fail($sformatf("%s not entered with wake latency %0d at the limit of %0d", what, wake,
                         16 * c.lat_at));
      end
      $display("RESULT wake_boundary case %0d %s: wake latency %0d allowed at LAT %0d, entry after %0d cycles", i,
               what, wake, c.lat_at, cyc - t0);
      inject_chunk();
      wait_active(3000);
    end
    urg_level_cmd = 2'd0;
  endtask

  // A cause that blocks the entry appears in the cycle the stalled entry
  // request would be granted. An inserted chunk, the port-side work term and
  // an urgent display read are seen one cycle late, so their own cycle may
  // still meet a grant.
  function automatic int entry_count(logic [4:0] op);
    case (op)
      MDC_OP_PDE: return n_pde;
      MDC_OP_SRE: return n_sre;
      default:    return n_prea;
    endcase
  endfunction

  // Hold the entry step in front of the scheduler until it is requested
  task automatic stall_entry(logic [4:0] op);
    longint t0;
    stall_op = op;
    stall_on = 1'b1;
    t0 = cyc;
    while (!(mreq_valid && mreq_op == op)) begin
      @(posedge clk);
      if (cyc - t0 > 5000) fail("no entry request for the race test");
    end
  endtask

  // Clear the race causes and wake the channel again
  task automatic end_race();
    stall_on = 1'b0;
    urg_pend_cmd = 1'b0;
    urg_level_cmd = 2'd0;
    wait_cycles(2);
    inject_chunk();
    while (txq_count == 0) @(posedge clk);
    wait_active(3000);
  endtask

  task automatic race_entry(int kind, logic [4:0] op);
    int n0;
    stall_entry(op);
    n0 = entry_count(op);
    @(negedge clk);
    race_kind = kind;
    race_req++;
    wait_cycles(3);
    if (!race_armed) fail("entry request withdrawn before the race cycle");
    if (entry_count(
            op
        ) != n0 &&
            !((kind == RACE_INSERT || kind == RACE_PORT || kind == RACE_URGENT) && entry_count(
            op
        ) == n0 + 1 && entry_grant_cyc == race_cyc))
      fail($sformatf("entry step %0d granted in or after the cycle of blocking cause %0d", op, kind
           ));
    end_race();
  endtask

  // The urgency level rises in the slot cycle of a granted entry command, so
  // the grant was legal and the command must be dropped from the slot. The
  // manager then withdraws the entry and sends no entry command while the
  // level stays up.
  task automatic race_slot(logic [4:0] op);
    int n0;
    int d0;
    stall_entry(op);
    wait_cycles(GRANT_MAX_WAIT + 1);
    if (!(mreq_valid && mreq_op == op)) fail("entry request withdrawn before the slot race");
    n0 = entry_count(op);
    d0 = n_drop;
    @(negedge clk);
    race_kind = RACE_SLOT;
    race_req++;
    @(negedge clk);
    @(negedge clk);
    if (!(entry_count(op) == n0 + 1 && entry_grant_cyc == race_cyc))
      fail($sformatf("entry step %0d not granted in the slot race cycle", op));
    if (!(slot_pick_q && slot_src == SRC_POWER && slot_op == op && !slot_valid && entry_drop))
      fail($sformatf("entry step %0d not dropped from the slot at a forbidden urgency level", op));
    wait_cycles(40);
    if (n_drop != d0 + 1) fail($sformatf("%0d entry commands dropped, expected 1", n_drop - d0));
    if (!pwr_active || mreq_valid) fail("entry still under way after its command was dropped");
    if (entry_count(op) != n0 + 1) fail("entry step granted again at a forbidden urgency level");
    end_race();
  endtask

  task automatic test_slot_races();
    $display("TEST slot_races");
    quiet_env();
    set_wake_times();
    // Level 2 allows neither state
    set_config(1, 0, 30, 0, {8'd0, 8'd0, 8'd2, 8'hFF});
    race_slot(MDC_OP_PDE);
    set_config(0, 1, 0, 60, {8'd0, 8'd0, 8'd2, 8'hFF});
    race_slot(MDC_OP_SRE);
    set_config(1, 0, 30, 0, {8'd0, 8'd0, 8'd2, 8'hFF});
    open_a_bank();
    race_slot(MDC_OP_PREA);
  endtask

  task automatic open_a_bank();
    int n;
    n = 0;
    while (sched_bank_open == 16'd0) begin
      inject_chunk();
      wait_active(3000);
      n++;
      if (n > 50) fail("traffic left no bank open");
    end
  endtask

  task automatic test_entry_races();
    int k;
    $display("TEST entry_races");
    quiet_env();
    set_wake_times();
    // Level 2 allows neither state, level 0 both
    for (k = RACE_PORT; k <= RACE_INSERT; k++) begin
      set_config(1, 0, 30, 0, {8'd0, 8'd0, 8'd2, 8'hFF});
      race_entry(k, MDC_OP_PDE);
      set_config(0, 1, 0, 60, {8'd0, 8'd0, 8'd2, 8'hFF});
      race_entry(k, MDC_OP_SRE);
    end
  endtask

  // The PREA of a self-refresh entry is withheld when exactly one of its two
  // gates holds: an abort with no refresh request, or a refresh request that
  // falls due after the headroom with no abort. One refresh is pulled in
  // first, so that the headroom needs no refresh and the bank stays open.
  task automatic test_sr_prea_gate();
    int kinds[3] = '{RACE_PORT, RACE_URGENT, RACE_REFRESH};
    $display("TEST sr_prea_gate");
    quiet_env();
    set_wake_times();
    foreach (kinds[i]) begin
      set_config(0, 0, 0, 60, 32'hFFFF_FFFF);
      ref_pull = 1'b1;
      while (ref_debt > -1) @(posedge clk);
      ref_pull = 1'b0;
      open_a_bank();
      set_config(0, 1, 0, 60, 32'hFFFF_FFFF);
      race_entry(kinds[i], MDC_OP_PREA);
    end
  endtask

  // Reset in mid-traffic, with a request in the first cycle after it
  task automatic reset_mid_run();
    $display("TEST reset_mid_run");
    @(negedge clk);
    rst_n = 1'b0;
    init_done = 1'b0;
    repeat (3) begin
      @(negedge clk);
      if (mreq_valid || pwr_hold || st_pstate != 2'd0 || ref_prep_req)
        fail("power manager outputs active during reset");
    end
    rst_n = 1'b1;
    inject_req++;
    repeat (8) @(posedge clk);
    init_done = 1'b1;
  endtask

  // Random mix of traffic, refresh, calibration, switches and urgency
  task automatic test_random(int cycles);
    $display("TEST random");
    quiet_env();
    traffic_on = 1'b1;
    traffic_gap_min = 20;
    traffic_gap_max = 1500;
    ref_on = 1'b1;
    ref_interval = 400 + ($urandom % 800);
    postpone = 1 + ($urandom % 8);
    cfg_ref0 = 32'(postpone);
    cal_on = 1'b1;
    seq_on = 1'b1;
    urg_random = 1'b1;
    tset_tcke = 8'(2 + $urandom % 12);
    tset_txp = 8'(2 + $urandom % 12);
    tset_tsr = 8'(4 + $urandom % 20);
    tset_txsr = 12'(20 + $urandom % 200);
    set_config(1, 1, 10 + $urandom % 80, 150 + $urandom % 400, {
               8'($urandom % 3), 8'(1 + $urandom % 4), 8'(2 + $urandom % 20), 8'hFF});
    wait_cycles(cycles / 2);
    reset_mid_run();
    wait_cycles(cycles / 2);
    traffic_on = 1'b0;
    cal_on = 1'b0;
    seq_on = 1'b0;
    urg_random = 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    quiet_env();
    stall_on = 1'b0;
    inject_req = 0;
    race_req = 0;
    race_kind = 0;
    stall_op = MDC_OP_PDE;
    urg_level_cmd = 2'd0;
    urg_pend_cmd = 1'b0;
    ref_interval = 1000;
    postpone = 4;
    cfg_ref0 = 32'd4;
    tset_txp = 8'd6;
    tset_tcke = 8'd4;
    tset_tsr = 8'd8;
    tset_txsr = 12'd40;
    // Read data time of 8 cycles, as DATA_CYCLES
    tset_rdly = 6'd5;
    tset_rwin = 4'd2;
    tset_wdly = 6'd4;
    set_config(0, 0, 64, 4096, 32'hFFFF_FFFF);
    init_done = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    cnt_rst_n = 1'b1;
    repeat (5) @(posedge clk);
    init_done = 1'b1;

    test_pd_order();
    test_sr_via_pd();
    test_refresh_in_pd();
    test_queued_work();
    test_urgent_at_sre();
    test_wake_latency();
    test_wake_boundary();
    test_entry_races();
    test_sr_prea_gate();
    test_slot_races();
    test_random(150000);

    $display("RESULT PDE %0d SRE %0d PDX %0d SRX %0d PD-to-SR %0d entry PREA %0d dropped %0d",
             n_pde, n_sre, n_pdx, n_srx, n_pd_sr, n_prea, n_drop);
    if (n_pde < 5 || n_sre < 3 || n_pd_sr < 1 || n_prea < 1) fail("scenario coverage too low");
    $display("PASS tb_power seed %0d", seed);
    $finish;
  end

endmodule
