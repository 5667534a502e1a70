// ============================================================================
// mdc_calib.v : ZQ calibration, retraining and PHY update manager
// ============================================================================

module mdc_calib (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Configuration
    // ------------------------------------------------------------------------
    input wire [31:0] cfg_ctrl,
    input wire [31:0] cfg_cal0,
    input wire [31:0] cfg_cal1,
    input wire [31:0] cfg_maint_win,
    input wire        ref_tick,
    input wire        init_done,
    input wire        seq_busy,

    // ------------------------------------------------------------------------
    // Channel state
    // ------------------------------------------------------------------------
    input wire        chan_idle,
    input wire        pif_idle,
    input wire        tm_idle,
    input wire [15:0] sched_bank_open,
    input wire        slot_valid,
    input wire [ 4:0] slot_op,
    input wire        slot_maint,
    input wire [ 1:0] slot_mreq,
    input wire        other_mreq_valid,
    input wire        pwr_active,
    input wire        pwr_sr,

    // ------------------------------------------------------------------------
    // Maintenance request
    // ------------------------------------------------------------------------
    output wire        mreq_valid,
    output reg  [ 4:0] mreq_op,
    output wire [ 3:0] mreq_bank,
    output wire [ 7:0] mreq_mra,
    output wire [ 7:0] mreq_mrop,
    output reg         mreq_force,
    output reg  [15:0] mreq_banks,
    output wire        cal_hold,
    output wire        cal_wake,

    // ------------------------------------------------------------------------
    // Refresh headroom before a window
    // ------------------------------------------------------------------------
    output reg        ref_prep_req,
    output wire [7:0] ref_prep_win,
    input  wire       ref_prep_done,

    // ------------------------------------------------------------------------
    // PHY handshakes
    // ------------------------------------------------------------------------
    input  wire phy_upd_req,
    output reg  phy_upd_ack,
    input  wire phy_train_req,
    output reg  phy_train_start,
    input  wire phy_train_done,

    // ------------------------------------------------------------------------
    // Retraining requests of other units
    // ------------------------------------------------------------------------
    input  wire oos_train_req,
    output reg  oos_train_done,
    input  wire seq_train_req,
    output reg  seq_train_done,

    // ------------------------------------------------------------------------
    // Status
    // ------------------------------------------------------------------------
    output wire st_train_busy,
    output reg  ev_train_done
);

  `include "mdc_defs.vh"
  `include "mdc_regmap.vh"

  localparam PERIOD_W = 16;
  localparam COUNT_W = 17;

  localparam [1:0] ZQ_IDLE = 2'd0;
  localparam [1:0] ZQ_START = 2'd1;
  localparam [1:0] ZQ_LATCH = 2'd2;

  localparam [1:0] HS_IDLE = 2'd0;
  localparam [1:0] HS_PREP = 2'd1;
  localparam [1:0] HS_PREA = 2'd2;
  localparam [1:0] HS_WINDOW = 2'd3;

  localparam KIND_UPDATE = 1'b0;
  localparam KIND_TRAIN = 1'b1;

  localparam [1:0] MREQ_CALIB = MDC_MREQ_CALIB;

  // ==========================================================================
  // Configuration fields
  // ==========================================================================

  wire cfg_zq_en = cfg_ctrl[CTRL_ZQ_EN];
  wire cfg_train_en = cfg_ctrl[CTRL_TRAIN_EN];
  wire [PERIOD_W-1:0] cfg_zq_period = cfg_cal0[CAL_PERIOD_LSB+:PERIOD_W];
  wire [PERIOD_W-1:0] cfg_zq_limit = cfg_cal0[CAL_LIMIT_LSB+:PERIOD_W];
  wire [PERIOD_W-1:0] cfg_tr_period = cfg_cal1[CAL_PERIOD_LSB+:PERIOD_W];
  wire [PERIOD_W-1:0] cfg_tr_limit = cfg_cal1[CAL_LIMIT_LSB+:PERIOD_W];
  wire [7:0] cfg_train_win = cfg_maint_win[WIN_TRAIN_LSB+:8];
  wire [7:0] cfg_upd_win = cfg_maint_win[WIN_UPD_LSB+:8];

  reg [1:0] cal_zq_state_q;
  reg [1:0] cal_hs_state_q;
  reg cal_hs_kind_q;

  // ==========================================================================
  // Interval counters
  // ==========================================================================
  // Both intervals count the refresh tick shared by the channels, which
  // keeps the elapsed part of a tick across a timing-set swap.

  wire slot_zqs = slot_valid && (slot_op == MDC_OP_ZQS);
  wire slot_ref = slot_valid && ((slot_op == MDC_OP_REFAB) || (slot_op == MDC_OP_REFPB));
  wire train_rise;

  reg [COUNT_W-1:0] cal_zq_cnt_q;
  reg [COUNT_W-1:0] cal_tr_cnt_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_zq_cnt_q <= {COUNT_W{1'b0}};
      cal_tr_cnt_q <= {COUNT_W{1'b0}};
    end else begin
      if (slot_zqs) cal_zq_cnt_q <= {COUNT_W{1'b0}};
      else if (ref_tick && !(&cal_zq_cnt_q)) cal_zq_cnt_q <= cal_zq_cnt_q + 1'b1;

      if (train_rise) cal_tr_cnt_q <= {COUNT_W{1'b0}};
      else if (ref_tick && !(&cal_tr_cnt_q)) cal_tr_cnt_q <= cal_tr_cnt_q + 1'b1;
    end
  end

  // Due and deadline flags
  reg cal_zq_due_q;
  reg cal_zq_force_q;
  reg cal_tr_due_q;
  reg cal_tr_force_q;
  reg cal_ref_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_zq_due_q   <= 1'b0;
      cal_zq_force_q <= 1'b0;
      cal_tr_due_q   <= 1'b0;
      cal_tr_force_q <= 1'b0;
      cal_ref_seen_q <= 1'b0;
    end else begin
      cal_zq_due_q <= !slot_zqs && (cal_zq_cnt_q >= {1'b0, cfg_zq_period});
      cal_zq_force_q <= !slot_zqs &&
          (cal_zq_cnt_q >= ({1'b0, cfg_zq_period} + {1'b0, cfg_zq_limit}));
      cal_tr_due_q <= !train_rise && (cal_tr_cnt_q >= {1'b0, cfg_tr_period});
      cal_tr_force_q <= !train_rise &&
          (cal_tr_cnt_q >= ({1'b0, cfg_tr_period} + {1'b0, cfg_tr_limit}));
      cal_ref_seen_q <= slot_ref;
    end
  end

  // ==========================================================================
  // Handshake causes
  // ==========================================================================

  // Idle placement works from the registered idle term, which is only a
  // policy input. The other requests and the timing engine's idle flag are
  // registered as well, to keep them off the slot-to-pick path.
  reg cal_idle_q;
  reg cal_other_q;
  reg cal_tm_idle_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_idle_q    <= 1'b0;
      cal_other_q   <= 1'b0;
      cal_tm_idle_q <= 1'b0;
    end else begin
      cal_idle_q    <= chan_idle;
      cal_other_q   <= other_mreq_valid;
      cal_tm_idle_q <= tm_idle;
    end
  end

  // Own command in the slot register, which stands for the grant
  wire own_slot = slot_valid && slot_maint && (slot_mreq == MREQ_CALIB);

  // Every counter has expired once the flag was up a cycle ago and nothing
  // has been loaded since
  wire tm_quiet = cal_tm_idle_q && !slot_valid;

  wire oos_cause = oos_train_req && !oos_train_done;
  wire seq_cause = seq_train_req && !seq_train_done;
  wire periodic_cause = cfg_train_en && cal_tr_due_q && !pwr_sr &&
      (cal_ref_seen_q || cal_idle_q || cal_tr_force_q);

  // A switch holds back every cause except its own retraining.
  wire train_allowed = init_done && !phy_train_done && (!seq_busy || seq_cause);
  wire train_want = train_allowed && (phy_train_req || oos_cause || seq_cause || periodic_cause);
  wire upd_want = init_done && !seq_busy && phy_upd_req;

  wire hs_idle = (cal_hs_state_q == HS_IDLE);
  wire zq_idle = (cal_zq_state_q == ZQ_IDLE);

  // ==========================================================================
  // ZQ calibration
  // ==========================================================================

  // Before its deadline a ZQS waits once refresh or the sequencer has had a
  // request for a cycle, so that it never splits a refresh step from its
  // REFAB.
  wire zq_place = cal_ref_seen_q || cal_idle_q || cal_zq_force_q;
  wire zq_allowed = cfg_zq_en && init_done && !seq_busy && !pwr_sr;
  wire zq_clear = cal_zq_force_q || !cal_other_q;
  wire zq_sent = own_slot && !zq_idle;

  reg [1:0] zq_state_d;
  always @(*) begin
    zq_state_d = cal_zq_state_q;
    case (cal_zq_state_q)
      ZQ_IDLE: begin
        if (cal_zq_due_q && zq_place && zq_allowed && zq_clear && hs_idle && !train_want &&
            !upd_want)
          zq_state_d = ZQ_START;
      end
      // A ZQS that has not gone out gives way to a handshake, a switch or
      // another maintenance request.
      ZQ_START: begin
        if (zq_sent) zq_state_d = ZQ_LATCH;
        else if (!zq_allowed || !zq_clear || !hs_idle) zq_state_d = ZQ_IDLE;
      end
      ZQ_LATCH: begin
        if (zq_sent) zq_state_d = ZQ_IDLE;
      end
      default: zq_state_d = ZQ_IDLE;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cal_zq_state_q <= ZQ_IDLE;
    else cal_zq_state_q <= zq_state_d;
  end

  // ==========================================================================
  // Update and retraining handshakes
  // ==========================================================================

  wire hs_sent = own_slot && (cal_hs_state_q == HS_PREA);
  wire is_train = (cal_hs_kind_q == KIND_TRAIN);

  // Nothing else may be picked in the cycle before the window opens, so the
  // slot is empty from the first cycle of phy_train_start or phy_upd_ack.
  wire prep_ready = pwr_active && ref_prep_req && ref_prep_done && pif_idle && zq_idle &&
      !cal_other_q;
  wire banks_closed = !(|sched_bank_open);

  // A switch that starts during the preparation goes first. Causes stay
  // pending and are served once it has finished.
  wire hs_yield = seq_busy && !(is_train && seq_cause);
  wire need_prea = prep_ready && is_train && !banks_closed;
  wire open_window = prep_ready && (!is_train || (banks_closed && tm_quiet));

  reg [1:0] hs_state_d;
  reg hs_kind_d;
  always @(*) begin
    hs_state_d = cal_hs_state_q;
    hs_kind_d  = cal_hs_kind_q;
    case (cal_hs_state_q)
      HS_IDLE: begin
        if (train_want) begin
          hs_state_d = HS_PREP;
          hs_kind_d  = KIND_TRAIN;
        end else if (upd_want) begin
          hs_state_d = HS_PREP;
          hs_kind_d  = KIND_UPDATE;
        end
      end
      HS_PREP: begin
        if (hs_yield || (!is_train && !phy_upd_req)) hs_state_d = HS_IDLE;
        else if (open_window) hs_state_d = HS_WINDOW;
        else if (need_prea) hs_state_d = HS_PREA;
      end
      HS_PREA: begin
        if (hs_sent) hs_state_d = HS_PREP;
        else if (hs_yield) hs_state_d = HS_IDLE;
      end
      HS_WINDOW: begin
        if (is_train ? phy_train_done : !phy_upd_req) hs_state_d = HS_IDLE;
      end
      default: hs_state_d = HS_IDLE;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_hs_state_q <= HS_IDLE;
      cal_hs_kind_q  <= KIND_UPDATE;
    end else begin
      cal_hs_state_q <= hs_state_d;
      cal_hs_kind_q  <= hs_kind_d;
    end
  end

  wire window_open = (cal_hs_state_q == HS_PREP) && (hs_state_d == HS_WINDOW);
  wire window_close = (cal_hs_state_q == HS_WINDOW) && (hs_state_d == HS_IDLE);
  assign train_rise = window_open && is_train;

  // Refresh headroom is requested once the power-state manager has handed
  // the channel over, so its own request has dropped for at least a cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ref_prep_req <= 1'b0;
    else if (hs_state_d == HS_IDLE) ref_prep_req <= 1'b0;
    else if (pwr_active) ref_prep_req <= 1'b1;
  end

  // One refresh more than the window is asked for, because a refresh can
  // fall due after the headroom handshake while PREA and the timing counters
  // are still being waited for.
  wire [7:0] window_len = (hs_kind_d == KIND_TRAIN) ? cfg_train_win : cfg_upd_win;
  reg  [7:0] cal_prep_win_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cal_prep_win_q <= 8'd1;
    else cal_prep_win_q <= (&window_len) ? window_len : window_len + 8'd1;
  end

  assign ref_prep_win = cal_prep_win_q;

  // Causes served by this retraining
  reg cal_oos_served_q;
  reg cal_seq_served_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_upd_ack <= 1'b0;
      phy_train_start <= 1'b0;
      cal_oos_served_q <= 1'b0;
      cal_seq_served_q <= 1'b0;
      oos_train_done <= 1'b0;
      seq_train_done <= 1'b0;
      ev_train_done <= 1'b0;
    end else begin
      if (window_open) begin
        phy_upd_ack <= !is_train;
        phy_train_start <= is_train;
      end else if (window_close) begin
        phy_upd_ack <= 1'b0;
        phy_train_start <= 1'b0;
      end

      if (train_rise) begin
        cal_oos_served_q <= oos_cause;
        cal_seq_served_q <= seq_cause;
      end

      oos_train_done <= window_close && is_train && cal_oos_served_q;
      seq_train_done <= window_close && is_train && cal_seq_served_q;
      ev_train_done  <= window_close && is_train;
    end
  end

  // ==========================================================================
  // Maintenance request
  // ==========================================================================

  always @(*) begin
    mreq_op    = MDC_OP_PREA;
    mreq_force = 1'b1;
    mreq_banks = 16'hFFFF;
    case (cal_zq_state_q)
      ZQ_START: begin
        mreq_op    = MDC_OP_ZQS;
        mreq_force = cal_zq_force_q;
        mreq_banks = 16'd0;
      end
      ZQ_LATCH: begin
        mreq_op    = MDC_OP_ZQL;
        mreq_banks = 16'd0;
      end
      default: ;
    endcase
  end

  // A ZQS is withdrawn in the same cycle a switch, a handshake or another
  // maintenance request begins.
  wire zq_start_valid = (cal_zq_state_q == ZQ_START) && zq_allowed && zq_clear && hs_idle;

  // The request is masked while its command sits in the slot register
  assign mreq_valid = !own_slot &&
      (zq_start_valid || (cal_zq_state_q == ZQ_LATCH) || (cal_hs_state_q == HS_PREA));
  assign mreq_bank = 4'd0;
  assign mreq_mra = 8'd0;
  assign mreq_mrop = 8'd0;

  // ==========================================================================
  // Channel control and status
  // ==========================================================================

  assign cal_hold = !hs_idle;
  assign cal_wake = !hs_idle;
  assign st_train_busy = !hs_idle && is_train;

  wire unused_bits = &{1'b0, cfg_maint_win[31:24], cfg_maint_win[7:0]};

endmodule
