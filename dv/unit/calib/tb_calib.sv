// ============================================================================
// tb_calib.sv : calibration and training manager unit testbench
// ============================================================================

module tb_calib;

  `include "mdc_defs.vh"
  `include "mdc_regmap.vh"

  localparam longint WATCHDOG = 3000000;
  localparam int GRANT_MAX_WAIT = 4;
  localparam int T_ZQCAL = 24;
  localparam int T_ZQLAT = 6;
  localparam int DATA_CYCLES = 10;
  localparam int TICK = 8;
  localparam int SERVE_BOUND = 4000;

  // Set points of the switch case. Every set keeps a tick of SWITCH_TICK_TIME
  // time units, as software must program TICK.
  localparam int SWITCH_SETS = 4;
  localparam int SWITCH_TICK_TIME = 48;
  localparam int SWITCH_HALF[SWITCH_SETS] = '{1, 2, 3, 4};
  localparam int SWITCH_ZQ_PERIOD = 6;
  localparam int SWITCH_INTERVALS = 40;

  // A tick is seen one or two cycles after the sum reaches a whole number,
  // so against the first tick seen at set 0 (period 2), a later one is
  // seen less than 2 units earlier and less than 14 units later than the
  // time grid.
  localparam int GRID_EARLY = 2;
  localparam int GRID_LATE = 14;

  // Slot sources
  localparam int SRC_NONE = 0;
  localparam int SRC_CAL = 1;
  localparam int SRC_REF = 2;
  localparam int SRC_TRAFFIC = 3;
  localparam int SRC_SEQ = 4;

  // ==========================================================================
  // Clock, reset and cycle count
  // ==========================================================================

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  logic   cnt_rst_n = 1'b0;
  longint cyc = 0;
  int     seed;

  // The period of a cycle is taken at its rising edge, so a set-point
  // switch changes it at a cycle boundary.
  int     clk_half = 1;
  int     clk_half_next = 1;

  initial begin
    #1;
    forever begin
      clk = 1'b1;
      clk_half = clk_half_next;
      #(clk_half) clk = 1'b0;
      #(clk_half);
    end
  end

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
  logic [31:0] cfg_cal0;
  logic [31:0] cfg_cal1;
  logic [31:0] cfg_maint_win;
  logic [11:0] tick_active = 12'(TICK);
  logic [11:0] tick_target;
  logic        tick_swap = 1'b0;
  logic        tick_ack_q = 1'b0;
  wire         ref_tick;
  logic        init_done;
  logic        seq_busy;
  wire         chan_idle;
  wire         pif_idle;
  wire         tm_idle;
  logic [15:0] sched_bank_open;
  logic        slot_valid;
  logic [ 4:0] slot_op;
  wire         other_mreq_valid;
  logic        pwr_active;
  logic        pwr_sr;
  wire         mreq_valid;
  wire  [ 4:0] mreq_op;
  wire  [ 3:0] mreq_bank;
  wire  [ 7:0] mreq_mra;
  wire  [ 7:0] mreq_mrop;
  wire         mreq_force;
  wire  [15:0] mreq_banks;
  logic        pick_cal;
  wire         cal_hold;
  wire         cal_wake;
  wire         ref_prep_req;
  wire  [ 7:0] ref_prep_win;
  logic        ref_prep_done;
  logic        phy_upd_req;
  wire         phy_upd_ack;
  logic        phy_train_req;
  wire         phy_train_start;
  logic        phy_train_done;
  logic        oos_train_req;
  wire         oos_train_done;
  logic        seq_train_req;
  wire         seq_train_done;
  wire         st_train_busy;
  wire         ev_train_done;

  mdc_calib u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_ctrl        (cfg_ctrl),
      .cfg_cal0        (cfg_cal0),
      .cfg_cal1        (cfg_cal1),
      .cfg_maint_win   (cfg_maint_win),
      .ref_tick        (ref_tick),
      .init_done       (init_done),
      .seq_busy        (seq_busy),
      .chan_idle       (chan_idle),
      .pif_idle        (pif_idle),
      .tm_idle         (tm_idle),
      .sched_bank_open (sched_bank_open),
      .slot_valid      (slot_valid),
      .slot_op         (slot_op),
      .slot_maint      (slot_maint),
      .slot_mreq       (slot_mreq),
      .other_mreq_valid(other_mreq_valid),
      .pwr_active      (pwr_active),
      .pwr_sr          (pwr_sr),
      .mreq_valid      (mreq_valid),
      .mreq_op         (mreq_op),
      .mreq_bank       (mreq_bank),
      .mreq_mra        (mreq_mra),
      .mreq_mrop       (mreq_mrop),
      .mreq_force      (mreq_force),
      .mreq_banks      (mreq_banks),
      .cal_hold        (cal_hold),
      .cal_wake        (cal_wake),
      .ref_prep_req    (ref_prep_req),
      .ref_prep_win    (ref_prep_win),
      .ref_prep_done   (ref_prep_done),
      .phy_upd_req     (phy_upd_req),
      .phy_upd_ack     (phy_upd_ack),
      .phy_train_req   (phy_train_req),
      .phy_train_start (phy_train_start),
      .phy_train_done  (phy_train_done),
      .oos_train_req   (oos_train_req),
      .oos_train_done  (oos_train_done),
      .seq_train_req   (seq_train_req),
      .seq_train_done  (seq_train_done),
      .st_train_busy   (st_train_busy),
      .ev_train_done   (ev_train_done)
  );

  // The refresh tick of the top level, driven through set-point switches
  mdc_tick #(
      .TICK_W(12)
  ) u_tick (
      .clk        (clk),
      .rst_n      (rst_n),
      .active_tick(tick_active),
      .target_tick(tick_target),
      .active_swap(tick_swap),
      .clkm_ack_q (tick_ack_q),
      .tick       (ref_tick)
  );

  // Switch handshake as the top level registers it
  bit tick_ack_req;
  bit tick_swap_req;

  always @(posedge clk) begin
    tick_ack_q <= tick_ack_req;
    tick_swap  <= tick_swap_req;
    if (tick_swap_req) tick_active <= tick_target;
  end

  // ==========================================================================
  // Environment controls, written only by the test sequence
  // ==========================================================================

  int            traffic_level;  // 0 none, 1 bursts, 2 every cycle
  bit            ref_on;
  int            ref_interval;
  int            postpone;
  int            pullin;
  bit            pwr_on;
  bit            seq_on;
  bit            upd_on;
  bit            train_on;
  bit            oos_on;
  int            win_min;
  int            win_max;
  int            ev_rate;
  int            zq_cut;
  bit            ref_hold;  // a refresh request that is not yet legal

  // ==========================================================================
  // Behavioral scheduler, slot and bank state
  // ==========================================================================

  logic   [31:0] rnd;
  int            slot_src;
  int            tm_left;
  int            data_busy;
  longint        quiet_until;
  longint        zqs_slot_cyc;
  int            cal_wait;

  always @(posedge clk) rnd <= $urandom;

  // Power-state model
  int   pwr_state;  // 0 active, 1 power-down, 2 self-refresh, 3 leaving
  int   pwr_timer;
  wire  lowpower = (pwr_state != 0);

  // Refresh model
  int   ref_debt;
  int   ref_timer;
  int   prep_age;
  int   prep_delay;
  logic ref_req;
  wire  ref_force = (ref_debt >= postpone);

  // Traffic model
  logic traffic_busy;
  int   traffic_timer;

  // Sequencer model
  logic seq_req_q;
  wire  seq_req = seq_req_q && !phy_train_start && !phy_upd_ack;
  int   seq_timer;

  assign other_mreq_valid = ref_req || seq_req || ref_hold;

  // Slot broadcast: the manager sees its grant as its own command in the slot
  wire slot_maint = slot_valid && (slot_src != SRC_TRAFFIC);
  wire [1:0] slot_mreq = (slot_src == SRC_CAL) ? 2'(MDC_MREQ_CALIB) :
      ((slot_src == SRC_SEQ) ? 2'(MDC_MREQ_SEQ) : 2'(MDC_MREQ_REFRESH));
  logic other_prev;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) other_prev <= 1'b0;
    else other_prev <= other_mreq_valid;
  end
  assign chan_idle = !traffic_busy && pif_idle;
  assign pif_idle = !slot_valid && (data_busy == 0);
  assign tm_idle = !slot_valid && (tm_left == 0);

  function automatic bit cal_legal(logic [4:0] op);
    if (lowpower) return 1'b0;
    case (op)
      MDC_OP_ZQL: return (cyc + 1 >= zqs_slot_cyc + T_ZQCAL);
      default: return 1'b1;
    endcase
  endfunction

  logic pick_ref;
  logic pick_seq;
  logic pick_traffic;
  wire  traffic_can = traffic_busy && !cal_hold && !lowpower && !seq_busy;
  wire  traffic_wants = traffic_can && ((traffic_level == 2) || rnd[6]);

  // Class order: forced maintenance, traffic, unforced maintenance
  always @(*) begin
    pick_ref = 1'b0;
    pick_seq = 1'b0;
    pick_traffic = 1'b0;
    pick_cal = 1'b0;
    if (rst_n && (cyc + 1 >= quiet_until)) begin
      if (ref_req && ref_force && !lowpower) pick_ref = 1'b1;
      else if (mreq_valid && mreq_force && cal_legal(
              mreq_op
          ) && (rnd[1:0] != 0 || cal_wait >= GRANT_MAX_WAIT))
        pick_cal = 1'b1;
      else if (seq_req && !lowpower && rnd[2]) pick_seq = 1'b1;
      else if (traffic_wants) pick_traffic = 1'b1;
      else if (ref_req && !lowpower && rnd[3]) pick_ref = 1'b1;
      else if (mreq_valid && !mreq_force && cal_legal(mreq_op) && rnd[4]) pick_cal = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid <= 1'b0;
      slot_op <= MDC_OP_NOP;
      slot_src <= SRC_NONE;
      sched_bank_open <= 16'd0;
      tm_left <= 0;
      data_busy <= 0;
      quiet_until <= 0;
      zqs_slot_cyc <= 0;
      cal_wait <= 0;
    end else begin
      slot_valid <= 1'b0;
      slot_op <= MDC_OP_NOP;
      slot_src <= SRC_NONE;
      cal_wait <= (mreq_valid && mreq_force && !pick_cal && cal_legal(
          mreq_op
      )) ? cal_wait + 1 : 0;
      if (slot_valid) tm_left <= 1 + ($urandom % 16);
      else if (tm_left > 0) tm_left <= tm_left - 1;
      if (slot_valid && slot_op == MDC_OP_RD) data_busy <= DATA_CYCLES;
      else if (data_busy > 0) data_busy <= data_busy - 1;

      if (slot_valid) begin
        case (slot_op)
          MDC_OP_ACT: sched_bank_open[rnd[11:8]] <= 1'b1;
          MDC_OP_PREA: sched_bank_open <= 16'd0;
          default: ;
        endcase
      end

      if (pick_cal) begin
        slot_valid <= 1'b1;
        slot_op <= mreq_op;
        slot_src <= SRC_CAL;
        if (mreq_op == MDC_OP_ZQS) zqs_slot_cyc <= cyc + 1;
        if (mreq_op == MDC_OP_ZQL) quiet_until <= cyc + 1 + T_ZQLAT;
      end else if (pick_ref) begin
        slot_valid <= 1'b1;
        slot_src <= SRC_REF;
        slot_op <= (sched_bank_open != 0) ? MDC_OP_PREA : MDC_OP_REFAB;
      end else if (pick_seq) begin
        slot_valid <= 1'b1;
        slot_src <= SRC_SEQ;
        slot_op <= MDC_OP_MRW;
      end else if (pick_traffic) begin
        slot_valid <= 1'b1;
        slot_src <= SRC_TRAFFIC;
        slot_op <= (sched_bank_open != 0 && rnd[5]) ? MDC_OP_RD : MDC_OP_ACT;
      end
    end
  end

  // Traffic phases
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      traffic_busy  <= 1'b0;
      traffic_timer <= 0;
    end else if (traffic_level == 2) begin
      traffic_busy <= 1'b1;
    end else if (traffic_level == 0) begin
      traffic_busy <= 1'b0;
    end else if (traffic_timer == 0) begin
      traffic_busy  <= !traffic_busy;
      traffic_timer <= traffic_busy ? 50 + ($urandom % 800) : 20 + ($urandom % 400);
    end else begin
      traffic_timer <= traffic_timer - 1;
    end
  end

  // Refresh: debt, requests and the headroom handshake. During a window the
  // engine issues nothing.
  wire prep_met = (ref_debt + ref_prep_win <= postpone) || (ref_debt <= -pullin);
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_debt <= 0;
      ref_timer <= 0;
      ref_req <= 1'b0;
      ref_prep_done <= 1'b0;
      prep_age <= 0;
      prep_delay <= 1;
    end else begin
      // The device refreshes itself in self-refresh, and the debt restarts
      // at 0 on exit.
      if (pwr_sr) begin
        ref_timer <= 0;
        ref_debt  <= 0;
      end else if (ref_on && ref_timer + 1 >= ref_interval) begin
        ref_timer <= 0;
        ref_debt <= ref_debt + 1 - ((slot_valid && slot_src == SRC_REF && slot_op == MDC_OP_REFAB) ? 1 : 0);
      end else begin
        ref_timer <= ref_timer + 1;
        if (slot_valid && slot_src == SRC_REF && slot_op == MDC_OP_REFAB) ref_debt <= ref_debt - 1;
      end

      if (pwr_sr) ref_req <= 1'b0;
      else if (pick_ref && sched_bank_open == 0) ref_req <= 1'b0;
      else if (ref_prep_req)
        ref_req <= !ref_prep_done && !prep_met &&
          !(slot_valid && slot_src == SRC_REF && slot_op == MDC_OP_REFAB);
      else
        ref_req <= ref_on && (ref_debt > 0) &&
          !(slot_valid && slot_src == SRC_REF && slot_op == MDC_OP_REFAB);

      if (!ref_prep_req) begin
        ref_prep_done <= 1'b0;
        prep_age <= 0;
        prep_delay <= 1 + ($urandom % 6);
      end else begin
        prep_age <= prep_age + 1;
        if (!ref_req && !(slot_valid && slot_src == SRC_REF) && prep_age >= prep_delay && prep_met)
          ref_prep_done <= 1'b1;
      end
    end
  end

  // Power-state model: enters after idle time, leaves for the manager
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_state <= 0;
      pwr_timer <= 0;
    end else begin
      case (pwr_state)
        0: begin
          if (!pwr_on || !chan_idle || cal_wake || mreq_valid || ref_req || seq_busy)
            pwr_timer <= 0;
          else pwr_timer <= pwr_timer + 1;
          if (pwr_on && pwr_timer > 200 && !cal_wake && !mreq_valid && sched_bank_open == 0)
            pwr_state <= rnd[7] ? 2 : 1;
        end
        1:
        if (cal_wake || mreq_valid || ref_req || traffic_busy || seq_busy) begin
          pwr_state <= 3;
          pwr_timer <= 2 + ($urandom % 10);
        end
        2:
        if (cal_wake || traffic_busy || seq_busy) begin
          pwr_state <= 3;
          pwr_timer <= 2 + ($urandom % 30);
        end
        default: begin
          if (pwr_timer == 0) pwr_state <= 0;
          else pwr_timer <= pwr_timer - 1;
        end
      endcase
    end
  end

  assign pwr_active = (pwr_state == 0);
  assign pwr_sr = (pwr_state == 2);

  // Sequencer: switch windows with their own retraining at the end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_busy <= 1'b0;
      seq_req_q <= 1'b0;
      seq_train_req <= 1'b0;
      seq_timer <= 0;
    end else begin
      // The sequencer keeps its commands out of an open window only
      seq_req_q <= seq_busy && !pick_seq && (seq_req_q || (($urandom % 20) == 0)) && !seq_train_req;
      if (!seq_busy) begin
        if (seq_on && ($urandom % ev_rate) == 0) begin
          seq_busy  <= 1'b1;
          seq_timer <= 30 + ($urandom % 200);
        end
      end else if (seq_train_req) begin
        if (seq_train_done) begin
          seq_train_req <= 1'b0;
          seq_busy <= 1'b0;
        end
      end else if (seq_timer == 0) begin
        if (rnd[8]) seq_train_req <= 1'b1;
        else seq_busy <= 1'b0;
      end else begin
        seq_timer <= seq_timer - 1;
      end
    end
  end

  // PHY: update and retraining requests with random windows
  int upd_timer;
  int train_timer;
  int train_phase;  // 0 idle, 1 requested, 2 in window, 3 done raised
  int force_upd;
  int force_train;
  int force_oos;
  int force_ack_upd;
  int force_ack_train;
  int force_ack_oos;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_upd_req <= 1'b0;
      phy_train_req <= 1'b0;
      phy_train_done <= 1'b0;
      oos_train_req <= 1'b0;
      upd_timer <= 0;
      train_timer <= 0;
      train_phase <= 0;
      force_ack_upd <= 0;
      force_ack_train <= 0;
      force_ack_oos <= 0;
    end else begin
      // Update: held until the window has lasted its length
      if (!phy_upd_req) begin
        if (!phy_upd_ack && ((upd_on && ($urandom % ev_rate) == 0) || force_upd != force_ack_upd)) begin
          phy_upd_req <= 1'b1;
          upd_timer <= win_min + ($urandom % (win_max - win_min + 1));
          force_ack_upd <= force_upd;
        end
      end else if (phy_upd_ack) begin
        if (upd_timer == 0) phy_upd_req <= 1'b0;
        else upd_timer <= upd_timer - 1;
      end

      // Retraining request, start, done
      case (train_phase)
        0: begin
          if (!phy_train_start && !phy_train_done &&
              ((train_on && ($urandom % ev_rate) == 0) || force_train != force_ack_train)) begin
            phy_train_req <= 1'b1;
            train_phase <= 1;
            force_ack_train <= force_train;
          end
        end
        1: begin
          if (phy_train_start) begin
            phy_train_req <= 1'b0;
            train_phase   <= 2;
            train_timer   <= win_min + ($urandom % (win_max - win_min + 1));
          end
        end
        default: ;
      endcase

      // Windows that the manager opened for other causes also end with done
      if (phy_train_start && !phy_train_done && train_phase != 1) begin
        if (train_phase != 2) begin
          train_phase <= 2;
          train_timer <= win_min + ($urandom % (win_max - win_min + 1));
        end else if (train_timer == 0) begin
          phy_train_done <= 1'b1;
        end else begin
          train_timer <= train_timer - 1;
        end
      end
      if (phy_train_done && !phy_train_start) begin
        phy_train_done <= 1'b0;
        train_phase <= 0;
      end

      // Out-of-step recovery asks for a retraining
      if (oos_train_done) oos_train_req <= 1'b0;
      else if (!oos_train_req && ((oos_on && ($urandom % ev_rate) == 0) || force_oos != force_ack_oos)) begin
        oos_train_req <= 1'b1;
        force_ack_oos <= force_oos;
      end
    end
  end

  // ==========================================================================
  // Reference model of the calibration and handshake rules
  // ==========================================================================

  longint tick_count;
  longint tick_time = 2 * TICK;
  longint tick_next_at = 0;
  longint zq_last_tick;
  longint train_last_tick;
  longint upd_since;
  longint train_since;
  longint oos_since;
  longint seq_since;
  bit     prea_for_train;
  bit     window_was;
  bit     seq_busy_prev;
  int     n_zqs;
  int     n_zqs_forced;
  int     n_zqs_after_ref;
  int     n_zqs_idle;
  int     n_zql;
  int     n_train;
  int     n_train_periodic;
  int     n_upd;
  int     n_oos_done;
  int     n_seq_done;
  int     n_cal_prea;
  int     max_debt_in_window;
  bit     zq_req_prev;
  longint last_ref_slot;
  longint last_idle_cyc;
  int     debt_at_start;
  longint zq_gap;
  bit     busy_prev;

  wire    zq_en_m = cfg_ctrl[CTRL_ZQ_EN];
  wire    train_en_m = cfg_ctrl[CTRL_TRAIN_EN];
  int     zq_period_m;
  int     zq_limit_m;
  int     tr_period_m;
  int     tr_limit_m;
  int     train_win_m;
  int     upd_win_m;
  assign zq_period_m = cfg_cal0[15:0];
  assign zq_limit_m  = cfg_cal0[31:16];
  assign tr_period_m = cfg_cal1[15:0];
  assign tr_limit_m  = cfg_cal1[31:16];
  assign train_win_m = cfg_maint_win[15:8];
  assign upd_win_m   = cfg_maint_win[23:16];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_count <= 0;
    end else if ($time >= tick_next_at) begin
      tick_count   <= tick_count + 1;
      tick_next_at <= tick_next_at + tick_time;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zq_last_tick <= 0;
      train_last_tick <= 0;
      upd_since <= 0;
      train_since <= 0;
      oos_since <= 0;
      seq_since <= 0;
      prea_for_train <= 1'b0;
      window_was <= 1'b0;
      seq_busy_prev <= 1'b0;
      if (!cnt_rst_n) n_zqs <= 0;
      if (!cnt_rst_n) n_zqs_forced <= 0;
      if (!cnt_rst_n) n_zqs_after_ref <= 0;
      if (!cnt_rst_n) n_zqs_idle <= 0;
      if (!cnt_rst_n) n_zql <= 0;
      if (!cnt_rst_n) n_train <= 0;
      if (!cnt_rst_n) n_train_periodic <= 0;
      if (!cnt_rst_n) n_upd <= 0;
      if (!cnt_rst_n) n_oos_done <= 0;
      if (!cnt_rst_n) n_seq_done <= 0;
      if (!cnt_rst_n) n_cal_prea <= 0;
      max_debt_in_window <= -100;
      zq_req_prev <= 1'b0;
      zq_gap <= 0;
      busy_prev <= 1'b0;
      last_ref_slot <= -100;
      last_idle_cyc <= -100;
    end else begin
      if (slot_valid && slot_op == MDC_OP_REFAB) last_ref_slot <= cyc;
      if (chan_idle) last_idle_cyc <= cyc;

      // No command at all while a window is open
      if ((phy_train_start || phy_upd_ack) && slot_valid)
        fail($sformatf("command %0d in the slot while a window is open", slot_op));
      if ((phy_train_start || phy_upd_ack) && mreq_valid)
        fail("calibration request while a window is open");

      // A refresh that falls due in a window stays owed, within the limit
      if ((phy_train_start || phy_upd_ack) && !window_was) max_debt_in_window <= ref_debt;
      else if ((phy_train_start || phy_upd_ack) && ref_debt > max_debt_in_window)
        max_debt_in_window <= ref_debt;
      if (ref_on && ref_debt > postpone)
        fail($sformatf("refresh debt %0d over POSTPONE %0d", ref_debt, postpone));

      // Before its deadline a ZQS waits for the other maintenance requests,
      // which the manager sees one cycle late
      if (mreq_valid && mreq_op == MDC_OP_ZQS && !mreq_force && other_prev)
        fail("ZQS requested before its deadline after another maintenance request was pending");

      // ZQ request placement, checked when the request appears
      zq_req_prev <= mreq_valid && mreq_op == MDC_OP_ZQS;
      if (mreq_valid && mreq_op == MDC_OP_ZQS && !zq_req_prev) begin
        if (!zq_en_m) fail("ZQ requested with CTRL.ZQ_EN clear");
        if (pwr_sr) fail("ZQ requested in self-refresh");
        if (tick_count - zq_last_tick + 1 < zq_period_m)
          fail($sformatf(
               "ZQ requested %0d ticks after the last, PERIOD %0d",
               tick_count - zq_last_tick,
               zq_period_m
               ));
        if (!(cyc - last_ref_slot <= 3 || cyc - last_idle_cyc <= 3 ||
              tick_count - zq_last_tick + 1 >= zq_period_m + zq_limit_m))
          fail("ZQ placed neither after a refresh, nor in idle time, nor at its deadline");
        if (mreq_force && tick_count - zq_last_tick + 1 < zq_period_m + zq_limit_m)
          fail("ZQ forced before its deadline");
      end

      // Grants to the manager
      if (pick_cal) begin
        case (mreq_op)
          MDC_OP_ZQS: begin
            n_zqs <= n_zqs + 1;
            if (mreq_force) n_zqs_forced <= n_zqs_forced + 1;
            else if (cyc - last_ref_slot <= 4) n_zqs_after_ref <= n_zqs_after_ref + 1;
            else n_zqs_idle <= n_zqs_idle + 1;
            zq_last_tick <= tick_count;
            zq_gap <= tick_count - zq_last_tick;
            if (seq_busy) fail("ZQS during a switch");
          end
          MDC_OP_ZQL: begin
            n_zql <= n_zql + 1;
            if (cyc + 1 > zqs_slot_cyc + T_ZQCAL + 2 * GRANT_MAX_WAIT + 4 + T_ZQLAT)
              fail("ZQL later than its first legal cycle allows");
          end
          MDC_OP_PREA: begin
            n_cal_prea <= n_cal_prea + 1;
            prea_for_train <= 1'b1;
            if (!(ref_prep_req && ref_prep_done)) fail("retraining PREA before refresh headroom");
          end
          default: fail($sformatf("calibration granted opcode %0d", mreq_op));
        endcase
      end

      // Window openings
      if (phy_train_start && !window_was) begin
        n_train <= n_train + 1;
        train_last_tick <= tick_count;
        prea_for_train <= 1'b0;
        debt_at_start <= ref_debt;
        if (sched_bank_open != 0) fail("retraining window with a bank open");
        if (tm_left != 0 || data_busy != 0)
          fail("retraining window before timing and data expired");
        if (!(ref_debt + train_win_m <= postpone || ref_debt <= 1 - pullin))
          fail($sformatf(
               "retraining window with debt %0d, TRAIN_WIN %0d, POSTPONE %0d",
               ref_debt,
               train_win_m,
               postpone
               ));
        if (!pwr_active) fail("retraining window outside the active power state");
        if (seq_busy_prev && !seq_train_req) fail("retraining during a switch");
        if (!(phy_train_req || oos_train_req || seq_train_req || train_en_m))
          fail("retraining without a cause");
        if (!phy_train_req && !oos_train_req && !seq_train_req) begin
          n_train_periodic <= n_train_periodic + 1;
          if (tick_count - train_last_tick + 1 < tr_period_m)
            fail($sformatf(
                 "periodic retraining %0d ticks after the last, PERIOD %0d",
                 tick_count - train_last_tick,
                 tr_period_m
                 ));
        end
      end
      if (phy_upd_ack && !window_was) begin
        n_upd <= n_upd + 1;
        if (prea_for_train) fail("PREA issued for an update window");
        if (data_busy != 0) fail("update window with data in flight");
        if (!(ref_debt + upd_win_m <= postpone || ref_debt <= 1 - pullin))
          fail($sformatf("update window with debt %0d, UPD_WIN %0d", ref_debt, upd_win_m));
        if (!pwr_active) fail("update window outside the active power state");
        if (seq_busy_prev) fail("update during a switch");
        if (!phy_upd_req) fail("update acknowledged without a request");
      end
      window_was <= phy_train_start || phy_upd_ack;
      seq_busy_prev <= seq_busy;

      // Status
      busy_prev <= st_train_busy;
      if (st_train_busy && !busy_prev && seq_busy_prev && !seq_train_req)
        fail("retraining preparation began during a switch");
      if (phy_train_start && !st_train_busy) fail("TRAIN_BUSY low in a retraining window");
      if (phy_upd_ack && st_train_busy) fail("TRAIN_BUSY high in an update window");
      if (ev_train_done && !(window_was && !phy_train_start))
        fail("TRAIN_DONE event outside the cycle phy_train_start fell");
      if (oos_train_done) n_oos_done <= n_oos_done + 1;
      if (seq_train_done) n_seq_done <= n_seq_done + 1;

      // Every cause is served within the bound
      upd_since   <= (phy_upd_req && !phy_upd_ack && !seq_busy) ? upd_since + 1 : 0;
      train_since <= (phy_train_req && !phy_train_start && !seq_busy) ? train_since + 1 : 0;
      oos_since   <= (oos_train_req && !seq_busy) ? oos_since + 1 : 0;
      seq_since   <= seq_train_req ? seq_since + 1 : 0;
      if (upd_since > SERVE_BOUND) fail("PHY update not acknowledged");
      if (train_since > SERVE_BOUND) fail("PHY retraining request not served");
      if (oos_since > SERVE_BOUND + 4 * win_max) fail("out-of-step retraining not served");
      if (seq_since > SERVE_BOUND + 4 * win_max) fail("switch retraining not served");
    end
  end

  // ==========================================================================
  // Tick and ZQ interval against time
  // ==========================================================================
  // Ticks are checked against a grid of SWITCH_TICK_TIME units anchored at
  // the first tick of the switch case. Each ZQ interval is checked in ticks
  // and in time, from the ZQS in the slot to the next ZQS request.
  bit     grid_start;
  bit     grid_on;
  longint grid_anchor;
  longint grid_index;
  longint grid_dev;
  longint grid_dev_min;
  longint grid_dev_max;
  longint zq_slot_time;
  int     zq_ticks_seen;
  int     zq_swaps_seen;
  bit     zq_slot_seen;
  int     n_zq_timed;
  int     n_zq_switched;
  int     n_switches;

  always @(posedge clk) begin
    if (grid_start && ref_tick) begin
      grid_anchor = $time;
      grid_index  = 0;
      grid_start  = 1'b0;
      grid_on     = 1'b1;
    end else if (!rst_n || !grid_on) begin
      zq_slot_seen <= 1'b0;
    end else begin
      if (ref_tick) begin
        grid_index = grid_index + 1;
        grid_dev = $time - (grid_anchor + grid_index * SWITCH_TICK_TIME);
        if (grid_dev < grid_dev_min) grid_dev_min = grid_dev;
        if (grid_dev > grid_dev_max) grid_dev_max = grid_dev;
        if (grid_dev <= -GRID_EARLY || grid_dev >= GRID_LATE)
          fail($sformatf("tick %0d seen %0d units off the time grid", grid_index, grid_dev));
      end

      if (slot_valid && slot_op == MDC_OP_ZQS) begin
        zq_slot_time  <= $time;
        zq_ticks_seen <= 0;
        zq_swaps_seen <= 0;
        zq_slot_seen  <= 1'b1;
      end else begin
        if (ref_tick) zq_ticks_seen <= zq_ticks_seen + 1;
        if (tick_swap) zq_swaps_seen <= zq_swaps_seen + 1;
      end

      if (mreq_valid && mreq_op == MDC_OP_ZQS && !zq_req_prev && zq_slot_seen) begin
        if (zq_ticks_seen != SWITCH_ZQ_PERIOD)
          fail($sformatf("ZQ requested after %0d ticks, PERIOD %0d", zq_ticks_seen,
                         SWITCH_ZQ_PERIOD));
        if ($time - zq_slot_time < (SWITCH_ZQ_PERIOD - 1) * SWITCH_TICK_TIME - 8 ||
            $time - zq_slot_time > SWITCH_ZQ_PERIOD * SWITCH_TICK_TIME + 40)
          fail($sformatf("ZQ requested %0d units after the last ZQS, tick %0d units, PERIOD %0d",
                         $time - zq_slot_time, SWITCH_TICK_TIME, SWITCH_ZQ_PERIOD));
        n_zq_timed <= n_zq_timed + 1;
        if (zq_swaps_seen != 0) n_zq_switched <= n_zq_switched + 1;
      end
    end
  end

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic quiet_env();
    traffic_level = 0;
    ref_on = 1'b0;
    pwr_on = 1'b0;
    seq_on = 1'b0;
    upd_on = 1'b0;
    train_on = 1'b0;
    oos_on = 1'b0;
    win_min = 20;
    win_max = 200;
    ev_rate = 5000;
    ref_hold = 1'b0;
  endtask

  // Register writes land in separate cycles, so interval fields settle
  // before the enables change.
  task automatic set_ctrl(bit zq_en, bit train_en);
    wait_cycles(2);
    cfg_ctrl = 32'd0;
    cfg_ctrl[CTRL_ZQ_EN] = zq_en;
    cfg_ctrl[CTRL_TRAIN_EN] = train_en;
  endtask

  task automatic wait_count(ref int counter, input int target, input int limit, input string what);
    longint t0;
    t0 = cyc;
    while (counter < target) begin
      @(posedge clk);
      if (cyc - t0 > limit) fail($sformatf("timed out waiting for %s", what));
    end
  endtask

  // ZQ start and latch in idle time
  task automatic test_zq_idle();
    int n0;
    $display("TEST zq_idle");
    quiet_env();
    cfg_cal0 = {16'd40, 16'd30};
    set_ctrl(1, 0);
    n0 = n_zqs;
    wait_count(n_zqs, n0 + 3, 3 * 80 * TICK, "ZQ in idle time");
    wait_count(n_zql, n0 + 3, 200, "ZQL");
    if (n_zqs_idle == 0) fail("no ZQ placed in idle time");
  endtask

  // Busy traffic with refreshes, ZQ due every 20 ticks
  task automatic busy_with_refresh();
    traffic_level = 2;
    ref_on = 1'b1;
    ref_interval = 60;
    postpone = 8;
    pullin = 8;
    cfg_cal0 = {16'd400, 16'd20};
    set_ctrl(1, 0);
  endtask

  // ZQ placed after a refresh under traffic
  task automatic test_zq_after_ref();
    int n0;
    $display("TEST zq_after_ref");
    quiet_env();
    busy_with_refresh();
    wait_cycles(20);
    traffic_level = 1;
    n0 = n_zqs_after_ref;
    wait_count(n_zqs_after_ref, n0 + 2, 4 * 440 * TICK, "ZQ after a refresh");
  endtask

  // A ZQS that traffic keeps from the slot gives way to an update that is
  // requested meanwhile, and is placed again afterwards
  task automatic test_zq_yield();
    int     n0;
    longint t0;
    $display("TEST zq_yield");
    quiet_env();
    win_min = 10;
    win_max = 40;
    cfg_maint_win = 32'h0001_0101;
    busy_with_refresh();
    repeat (3) begin
      t0 = cyc;
      while (!(mreq_valid && (mreq_op == MDC_OP_ZQS) && !mreq_force)) begin
        @(posedge clk);
        if (cyc - t0 > 100 * TICK * 30) fail("no unforced ZQS request under traffic");
      end
      wait_cycles(2);
      @(negedge clk);
      n0 = n_upd;
      force_upd++;
      wait_count(n_upd, n0 + 1, SERVE_BOUND, "update while a ZQS waited for the slot");
      wait_cycles(200);
    end
    traffic_level = 0;
    set_ctrl(0, 0);
    wait_cycles(2000);

    // A withdrawn ZQS is placed again by the rules, so a refresh request
    // that goes away without a refresh does not let it back under traffic.
    // Each refresh is forced here, and the placement check above fails on a
    // ZQS that comes back between two of them.
    $display("TEST zq_replace");
    postpone = 1;
    traffic_level = 2;
    set_ctrl(1, 0);
    repeat (3) begin
      t0 = cyc;
      while (!(mreq_valid && (mreq_op == MDC_OP_ZQS) && !mreq_force &&
               (cyc - last_ref_slot >= 8) && (cyc - last_ref_slot <= 12))) begin
        @(posedge clk);
        if (cyc - t0 > 100 * TICK * 30) fail("no unforced ZQS request after a refresh");
      end
      @(negedge clk);
      ref_hold = 1'b1;
      wait_cycles(4);
      @(negedge clk);
      ref_hold = 1'b0;
      wait_cycles(100);
    end
    traffic_level = 0;
    set_ctrl(0, 0);
    wait_cycles(2000);
  endtask

  // Deadline force under traffic that never leaves room
  task automatic test_zq_deadline();
    int n0;
    $display("TEST zq_deadline");
    quiet_env();
    traffic_level = 2;
    cfg_cal0 = {16'd25, 16'd30};
    set_ctrl(1, 0);
    n0 = n_zqs_forced;
    repeat (4) begin
      wait_count(n_zqs_forced, n0 + 1, 60 * TICK + 100, "forced ZQ");
      n0 = n_zqs_forced;
      @(posedge clk);
      // Only the deadline can place a ZQ here, so every gap is PERIOD+LIMIT
      if (n_zqs > 1 && (zq_gap < 25 + 30 - 1 || zq_gap > 25 + 30 + 1))
        fail($sformatf("forced ZQ %0d ticks after the last, deadline at %0d", zq_gap, 25 + 30));
    end
    traffic_level = 0;
  endtask

  // A refresh request that is up when ZQ falls due holds the ZQS back until
  // it has gone, and only the deadline overrides it.
  task automatic test_zq_refresh_due();
    int n0;
    int f0;
    $display("TEST zq_refresh_due");
    quiet_env();
    cfg_cal0 = {16'd20, 16'd30};
    set_ctrl(1, 0);
    repeat (3) begin
      // Released before the deadline
      n0 = n_zqs;
      wait_count(n_zqs, n0 + 1, 60 * TICK + 200, "ZQ before the refresh case");
      n0 = n_zqs;
      while (tick_count - zq_last_tick + 1 < zq_period_m) @(posedge clk);
      @(negedge clk);
      ref_hold = 1'b1;
      wait_cycles(10 * TICK + ($urandom % TICK));
      if (n_zqs != n0) fail("ZQS granted while a refresh request was up before the deadline");
      @(negedge clk);
      ref_hold = 1'b0;
      f0 = n_zqs_forced;
      wait_count(n_zqs, n0 + 1, 100, "ZQ after the refresh request went");
      if (n_zqs_forced != f0)
        fail("ZQ after the refresh request went was forced before its deadline");

      // Held past the deadline
      n0 = n_zqs;
      f0 = n_zqs_forced;
      while (tick_count - zq_last_tick + 1 < zq_period_m) @(posedge clk);
      @(negedge clk);
      ref_hold = 1'b1;
      wait_count(n_zqs_forced, f0 + 1, (zq_limit_m + 2) * TICK + 100,
                 "forced ZQ under a refresh request");
      if (n_zqs != n0 + 1) fail("unforced ZQS under a refresh request");
      @(negedge clk);
      ref_hold = 1'b0;
    end
    set_ctrl(0, 0);
    wait_cycles(200);
  endtask

  // Retraining at each trigger, one at a time
  task automatic test_train_triggers();
    int n0;
    $display("TEST train_triggers");
    quiet_env();
    cfg_cal1 = {16'd20, 16'd50};
    cfg_maint_win = {8'd0, 8'd1, 8'd2, 8'd1};
    ref_on = 1'b1;
    ref_interval = 300;
    postpone = 4;
    pullin = 4;
    set_ctrl(0, 1);
    // Periodic
    n0 = n_train_periodic;
    wait_count(n_train_periodic, n0 + 2, 3 * 80 * TICK + 2000, "periodic retraining");
    set_ctrl(0, 0);
    wait_cycles(500);
    // PHY request
    n0 = n_train;
    @(negedge clk);
    force_train++;
    wait_count(n_train, n0 + 1, SERVE_BOUND, "PHY retraining");
    wait_cycles(400);
    // Out-of-step recovery
    n0 = n_oos_done;
    @(negedge clk);
    force_oos++;
    wait_count(n_oos_done, n0 + 1, SERVE_BOUND, "out-of-step retraining");
    // Two causes pending together are served by one retraining
    wait_cycles(50);
    traffic_level = 2;
    wait_cycles(50);
    n0 = n_train;
    @(negedge clk);
    force_oos++;
    force_train++;
    wait_count(n_train, n0 + 1, SERVE_BOUND, "merged retraining");
    traffic_level = 0;
    wait_cycles(600);
    if (n_train != n0 + 1) fail("two pending causes took two retrainings");
    if (oos_train_req) fail("out-of-step request left unanswered");
    // A switch holds a PHY request back until its own retraining
    seq_on = 1'b0;
  endtask

  // Update handshake in every power state
  task automatic test_update();
    int n0;
    $display("TEST update");
    quiet_env();
    set_ctrl(0, 0);
    cfg_maint_win = {8'd0, 8'd2, 8'd1, 8'd1};
    ref_on = 1'b1;
    ref_interval = 200;
    postpone = 3;
    pullin = 2;
    pwr_on = 1'b1;
    traffic_level = 1;
    n0 = n_upd;
    repeat (6) begin
      @(negedge clk);
      force_upd++;
      wait_count(n_upd, n0 + 1, SERVE_BOUND, "update acknowledge");
      n0 = n_upd;
      wait_cycles(300 + ($urandom % 400));
    end
    // Update and retraining requested together
    @(negedge clk);
    force_upd++;
    force_train++;
    n0 = n_upd;
    wait_count(n_upd, n0 + 1, 2 * SERVE_BOUND, "update after retraining");
  endtask

  // Review case: refresh debt at its limit and a long retraining window
  task automatic test_debt_limit_long_window();
    int n0;
    $display("TEST debt_limit_long_window");
    quiet_env();
    set_ctrl(0, 0);
    postpone = 6;
    pullin = 2;
    ref_interval = 120;
    // Debt is run up to the limit under traffic with refresh held off
    traffic_level = 2;
    ref_on = 1'b1;
    cfg_maint_win = {8'd0, 8'd0, 8'd4, 8'd1};
    while (ref_debt < postpone) @(posedge clk);
    // The window lasts close to TRAIN_WIN intervals
    win_min = 3 * 120 + 60;
    win_max = 4 * 120 - 20;
    n0 = n_train;
    @(negedge clk);
    force_train++;
    wait_count(n_train, n0 + 1, SERVE_BOUND, "retraining at the debt limit");
    if (debt_at_start > postpone - 4) fail("headroom not restored before the window");
    while (phy_train_start) @(posedge clk);
    if (max_debt_in_window > postpone) fail("debt over the limit during the window");
    $display("RESULT debt at window start %0d, peak in window %0d, POSTPONE %0d", debt_at_start,
             max_debt_in_window, postpone);
    traffic_level = 0;
    win_min = 20;
    win_max = 200;
    wait_cycles(2000);
  endtask

  // Short refresh intervals, so that refreshes fall due while PREA and the
  // timing counters are waited for after the headroom handshake
  task automatic test_headroom_tail();
    int n0;
    $display("TEST headroom_tail");
    quiet_env();
    set_ctrl(0, 0);
    postpone = 4;
    pullin = 4;
    ref_interval = 40;
    cfg_maint_win = {8'd0, 8'd0, 8'd2, 8'd1};
    traffic_level = 2;
    ref_on = 1'b1;
    win_min = 2 * 40 - 4;
    win_max = 2 * 40 - 2;
    repeat (12) begin
      while (ref_debt < postpone) @(posedge clk);
      n0 = n_train;
      @(negedge clk);
      force_train++;
      wait_count(n_train, n0 + 1, SERVE_BOUND, "retraining with short intervals");
      while (phy_train_start || phy_train_done) @(posedge clk);
      wait_cycles($urandom % 40);
    end
    traffic_level = 0;
    win_min = 20;
    win_max = 200;
    wait_cycles(500);
  endtask

  // Reset in mid-traffic, with a request in the first cycle after it
  task automatic reset_mid_run();
    $display("TEST reset_mid_run");
    @(negedge clk);
    // A ZQS whose ZQL was still owed is cut short by the reset
    zq_cut += n_zqs - n_zql;
    rst_n = 1'b0;
    init_done = 1'b0;
    repeat (3) begin
      @(negedge clk);
      if (mreq_valid || phy_upd_ack || phy_train_start || cal_hold || ref_prep_req ||
          oos_train_done || seq_train_done || st_train_busy)
        fail("calibration manager outputs active during reset");
    end
    rst_n = 1'b1;
    force_upd++;
    repeat (8) @(posedge clk);
    init_done = 1'b1;
  endtask

  // Set-point switch as the top level makes it: the target period is
  // derived first, the clock takes its new period in the first cycle of the
  // registered acknowledge, and the active set is swapped a few cycles later.
  task automatic tick_switch(int half, int tick);
    @(negedge clk);
    tick_target = 12'(tick);
    wait_cycles(12);
    @(negedge clk);
    clk_half_next = half;
    tick_ack_req  = 1'b1;
    wait_cycles(1 + $urandom % 4);
    @(negedge clk);
    tick_ack_req  = 1'b0;
    tick_swap_req = 1'b1;
    @(negedge clk);
    tick_swap_req = 1'b0;
    n_switches++;
  endtask

  // ZQ intervals in idle time while set points switch at random cycles
  task automatic test_zq_switch();
    int set_index;
    bit switch_stop;
    $display("TEST zq_switch");
    quiet_env();
    set_ctrl(0, 0);
    tick_switch(SWITCH_HALF[0], SWITCH_TICK_TIME / (2 * SWITCH_HALF[0]));
    wait_cycles(30);
    grid_dev_min = 0;
    grid_dev_max = 0;
    grid_start = 1'b1;
    while (!grid_on) @(posedge clk);
    tick_time = SWITCH_TICK_TIME;
    tick_next_at = grid_anchor + SWITCH_TICK_TIME;

    cfg_cal0 = {16'd200, 16'(SWITCH_ZQ_PERIOD)};
    set_ctrl(1, 0);
    n_zq_timed = 0;
    n_zq_switched = 0;
    switch_stop = 1'b0;
    fork
      begin
        wait_count(n_zq_timed, SWITCH_INTERVALS, SWITCH_INTERVALS * 8 * SWITCH_ZQ_PERIOD *
                   SWITCH_TICK_TIME, "ZQ intervals across switches");
        switch_stop = 1'b1;
      end
      begin
        while (!switch_stop) begin
          wait_cycles($urandom % 60);
          if (!switch_stop) begin
            set_index = $urandom % SWITCH_SETS;
            tick_switch(SWITCH_HALF[set_index], SWITCH_TICK_TIME / (2 * SWITCH_HALF[set_index]));
          end
        end
      end
    join
    set_ctrl(0, 0);
    $display("RESULT zq_switch %0d intervals (%0d with a swap), %0d switches, %0d ticks %0d to %0d units off the grid",
             n_zq_timed, n_zq_switched, n_switches, grid_index, grid_dev_min, grid_dev_max);
    if (n_zq_switched < SWITCH_INTERVALS / 2) fail("too few ZQ intervals with a swap inside");

    grid_on = 1'b0;
    tick_switch(1, TICK);
    tick_time = 2 * TICK;
    tick_next_at = $time + 2 * TICK;
    wait_cycles(200);
  endtask

  // Random mix
  task automatic test_random(int cycles);
    $display("TEST random");
    quiet_env();
    traffic_level = 1;
    ref_on = 1'b1;
    ref_interval = 150 + ($urandom % 300);
    postpone = 2 + ($urandom % 7);
    pullin = 1 + $urandom % 5;
    pwr_on = 1'b1;
    seq_on = 1'b1;
    upd_on = 1'b1;
    train_on = 1'b1;
    oos_on = 1'b1;
    ev_rate = 3000;
    win_min = 10;
    win_max = 100;
    cfg_cal0 = {16'(10 + $urandom % 60), 16'(30 + $urandom % 200)};
    cfg_cal1 = {16'(20 + $urandom % 80), 16'(80 + $urandom % 400)};
    cfg_maint_win = {8'd0, 8'(1 + $urandom % 2), 8'(1 + $urandom % 2), 8'd1};
    set_ctrl(1, 1);
    wait_cycles(cycles / 2);
    reset_mid_run();
    wait_cycles(cycles / 2);
    quiet_env();
    set_ctrl(0, 0);
    wait_cycles(3000);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    quiet_env();
    force_upd = 0;
    zq_cut = 0;
    force_train = 0;
    force_oos = 0;
    ref_hold = 1'b0;
    postpone = 8;
    pullin = 8;
    ref_interval = 1000;
    cfg_cal0 = {16'd256, 16'd1024};
    cfg_cal1 = {16'd256, 16'd1024};
    cfg_maint_win = 32'h0001_0101;
    tick_target = 12'(TICK);
    tick_ack_req = 1'b0;
    tick_swap_req = 1'b0;
    set_ctrl(0, 0);
    init_done = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    cnt_rst_n = 1'b1;
    repeat (5) @(posedge clk);
    init_done = 1'b1;

    test_zq_idle();
    test_zq_after_ref();
    test_zq_deadline();
    test_zq_refresh_due();
    test_zq_yield();
    test_train_triggers();
    test_update();
    test_debt_limit_long_window();
    test_headroom_tail();
    test_zq_switch();
    test_random(200000);

    $display("RESULT ZQS %0d (forced %0d, after refresh %0d, idle %0d) ZQL %0d", n_zqs,
             n_zqs_forced, n_zqs_after_ref, n_zqs_idle, n_zql);
    $display("RESULT retraining %0d (periodic %0d, PREA %0d) updates %0d oos %0d switch %0d",
             n_train, n_train_periodic, n_cal_prea, n_upd, n_oos_done, n_seq_done);
    if (n_zqs != n_zql + zq_cut) fail("ZQS and ZQL counts differ");
    if (n_seq_done == 0 || n_cal_prea == 0 || n_upd < 7) fail("scenario coverage too low");
    $display("PASS tb_calib seed %0d", seed);
    $finish;
  end

endmodule
