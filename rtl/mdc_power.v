// ============================================================================
// mdc_power.v : idle power-down and self-refresh manager
// ============================================================================

module mdc_power (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Configuration
    // ------------------------------------------------------------------------
    input wire [31:0] cfg_ctrl,
    input wire [31:0] cfg_pwr0,
    input wire [31:0] cfg_pwr1,
    input wire [31:0] cfg_ref0,
    input wire [ 7:0] tset_txp,
    input wire [ 7:0] tset_tcke,
    input wire [ 7:0] tset_tsr,
    input wire [11:0] tset_txsr,
    input wire [ 5:0] tset_rdly,
    input wire [ 3:0] tset_rwin,
    input wire [ 5:0] tset_wdly,
    input wire        init_done,

    // ------------------------------------------------------------------------
    // Channel activity
    // ------------------------------------------------------------------------
    input wire        txq_empty,
    input wire        ins_valid,
    input wire        port_chunk_pend,
    input wire        pif_idle,
    input wire        urgent_active,
    input wire        disp_rd_pend,
    input wire [ 1:0] urgency_level,
    input wire        ref_mreq_valid,
    input wire        cal_mreq_valid,
    input wire        cal_wake,
    input wire        seq_busy,
    input wire [15:0] sched_bank_open,
    input wire        slot_valid,
    input wire [ 4:0] slot_op,
    input wire        slot_maint,
    input wire [ 1:0] slot_mreq,

    // ------------------------------------------------------------------------
    // Maintenance request
    // ------------------------------------------------------------------------
    output wire        mreq_valid,
    output reg  [ 4:0] mreq_op,
    output wire [ 3:0] mreq_bank,
    output wire [ 7:0] mreq_mra,
    output wire [ 7:0] mreq_mrop,
    output wire        mreq_force,
    output wire [15:0] mreq_banks,
    output wire        entry_drop,

    // ------------------------------------------------------------------------
    // Refresh headroom before SRE
    // ------------------------------------------------------------------------
    output wire       ref_prep_req,
    output wire [7:0] ref_prep_win,
    input  wire       ref_prep_done,

    // ------------------------------------------------------------------------
    // Status
    // ------------------------------------------------------------------------
    output wire       pwr_hold,
    output wire       pwr_active,
    output wire       pwr_sr,
    output wire [1:0] st_pstate
);

  `include "mdc_defs.vh"
  `include "mdc_regmap.vh"

  localparam IDLE_W = 16;
  localparam STATE_W = 4;
  localparam EXIT_W = 9;
  localparam PD_LAT_W = 10;
  localparam SR_LAT_W = 13;
  localparam LIMIT_W = 13;
  localparam NUM_LEVELS = 4;
  localparam DATA_W = 7;

  localparam [STATE_W-1:0] ST_ACTIVE = 4'd0;
  localparam [STATE_W-1:0] ST_PD_PREA = 4'd1;
  localparam [STATE_W-1:0] ST_PD_ENTER = 4'd2;
  localparam [STATE_W-1:0] ST_PD = 4'd3;
  localparam [STATE_W-1:0] ST_PD_EXIT = 4'd4;
  localparam [STATE_W-1:0] ST_SR_PREP = 4'd5;
  localparam [STATE_W-1:0] ST_SR_PREA = 4'd6;
  localparam [STATE_W-1:0] ST_SR_ENTER = 4'd7;
  localparam [STATE_W-1:0] ST_SR = 4'd8;
  localparam [STATE_W-1:0] ST_SR_EXIT = 4'd9;

  localparam [1:0] PSTATE_ACTIVE = 2'd0;
  localparam [1:0] PSTATE_PD = 2'd1;
  localparam [1:0] PSTATE_SR = 2'd2;

  localparam [7:0] LAT_NO_LIMIT = 8'hFF;

  // Wake latency terms
  localparam [7:0] ENTER_SHORT = 8'd6;
  localparam [EXIT_W-1:0] EXIT_LEAD = 9'd4;
  localparam [EXIT_W-1:0] EXIT_MIN = 9'd10;
  localparam [PD_LAT_W-1:0] PD_CHARGE_MIN = 10'd14;
  localparam [SR_LAT_W-1:0] SR_CHARGE_MIN = 13'd14;

  localparam [1:0] MREQ_POWER = MDC_MREQ_POWER;

  // ==========================================================================
  // Configuration fields
  // ==========================================================================

  wire cfg_pd_en = cfg_ctrl[CTRL_PD_EN];
  wire cfg_sr_en = cfg_ctrl[CTRL_SR_EN];
  wire [IDLE_W-1:0] cfg_pd_idle = cfg_pwr0[PWR_PD_IDLE_LSB+:IDLE_W];
  wire [IDLE_W-1:0] cfg_sr_idle = cfg_pwr0[PWR_SR_IDLE_LSB+:IDLE_W];
  wire [3:0] cfg_postpone = cfg_ref0[REF_POSTPONE_LSB+:4];

  reg [STATE_W-1:0] pwr_state_q;
  reg pwr_to_sr_q;

  // ==========================================================================
  // Wake latency against the allowed latency per urgency level
  // ==========================================================================

  // The charged wake latency is max(max(tCKE + 4, 10) + tXP, 14) in
  // power-down, and the same with tSR and tXSR in self-refresh. It takes two
  // register stages, so that the compare adds no path from the timing set.
  reg [EXIT_W-1:0] pwr_pd_exit_q;
  reg [EXIT_W-1:0] pwr_sr_exit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_pd_exit_q <= {EXIT_W{1'b0}};
      pwr_sr_exit_q <= {EXIT_W{1'b0}};
    end else begin
      pwr_pd_exit_q <= (tset_tcke < ENTER_SHORT) ? EXIT_MIN : {1'b0, tset_tcke} + EXIT_LEAD;
      pwr_sr_exit_q <= (tset_tsr < ENTER_SHORT) ? EXIT_MIN : {1'b0, tset_tsr} + EXIT_LEAD;
    end
  end

  wire [PD_LAT_W-1:0] pd_charge = {1'b0, pwr_pd_exit_q} + {2'd0, tset_txp};
  wire [SR_LAT_W-1:0] sr_charge = {4'd0, pwr_sr_exit_q} + {1'b0, tset_txsr};

  reg  [PD_LAT_W-1:0] pwr_pd_lat_q;
  reg  [SR_LAT_W-1:0] pwr_sr_lat_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_pd_lat_q <= {PD_LAT_W{1'b0}};
      pwr_sr_lat_q <= {SR_LAT_W{1'b0}};
    end else begin
      pwr_pd_lat_q <= (pd_charge < PD_CHARGE_MIN) ? PD_CHARGE_MIN : pd_charge;
      pwr_sr_lat_q <= (sr_charge < SR_CHARGE_MIN) ? SR_CHARGE_MIN : sr_charge;
    end
  end

  // The allowed latency is in units of 16 cycles.
  reg [NUM_LEVELS-1:0] level_pd_ok;
  reg [NUM_LEVELS-1:0] level_sr_ok;
  integer lv;

  always @(*) begin
    for (lv = 0; lv < NUM_LEVELS; lv = lv + 1) begin
      level_pd_ok[lv] = (cfg_pwr1[lv*PWR_LAT_ENTRY_W+:PWR_LAT_ENTRY_W] == LAT_NO_LIMIT) ||
          ({{(LIMIT_W - PD_LAT_W) {1'b0}}, pwr_pd_lat_q} <=
           {1'b0, cfg_pwr1[lv*PWR_LAT_ENTRY_W+:PWR_LAT_ENTRY_W], 4'd0});
      level_sr_ok[lv] = (cfg_pwr1[lv*PWR_LAT_ENTRY_W+:PWR_LAT_ENTRY_W] == LAT_NO_LIMIT) ||
          (pwr_sr_lat_q <= {1'b0, cfg_pwr1[lv*PWR_LAT_ENTRY_W+:PWR_LAT_ENTRY_W], 4'd0});
    end
  end

  // The urgency level arrives straight from the port and is registered
  // here, after the level select, so that it reaches neither the request nor
  // the entry drop in its own cycle.
  reg pwr_pd_ok_q;
  reg pwr_sr_ok_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_pd_ok_q <= 1'b0;
      pwr_sr_ok_q <= 1'b0;
    end else begin
      pwr_pd_ok_q <= level_pd_ok[urgency_level];
      pwr_sr_ok_q <= level_sr_ok[urgency_level];
    end
  end

  wire pd_lat_ok = pwr_pd_ok_q;
  wire sr_lat_ok = pwr_sr_ok_q;

  // ==========================================================================
  // Activity and wake causes
  // ==========================================================================

  // The port-side terms and the insert strobe arrive over long wires, so
  // they are taken through a flop here. The queue count covers an inserted
  // chunk from the next cycle on.
  reg  pwr_ins_q;
  reg  pwr_chunk_q;
  reg  pwr_urgent_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_ins_q    <= 1'b0;
      pwr_chunk_q  <= 1'b0;
      pwr_urgent_q <= 1'b0;
    end else begin
      pwr_ins_q    <= ins_valid;
      pwr_chunk_q  <= port_chunk_pend;
      pwr_urgent_q <= urgent_active && disp_rd_pend;
    end
  end

  wire traffic_now = pwr_ins_q || !txq_empty || pwr_chunk_q;
  wire urgent_pend = pwr_urgent_q;
  wire wake_any = traffic_now || cal_wake || seq_busy;
  wire wake_pd = wake_any || ref_mreq_valid || cal_mreq_valid;

  // Own command in the slot register, which stands for the grant
  wire own_slot = slot_valid && slot_maint && (slot_mreq == MREQ_POWER);

  // Traffic command in the slot, then the data time of a column command in
  // programmed values (RDLY + RWIN + 1 after RD, WDLY + 1 after WR), so that
  // data of maintenance commands never extends it.
  reg  [DATA_W-1:0] pwr_rd_time_q;
  reg  [DATA_W-1:0] pwr_wr_time_q;
  reg  [DATA_W-1:0] pwr_data_cnt_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_rd_time_q <= {DATA_W{1'b0}};
      pwr_wr_time_q <= {DATA_W{1'b0}};
    end else begin
      pwr_rd_time_q <= {1'b0, tset_rdly} + {3'd0, tset_rwin} + 1'b1;
      pwr_wr_time_q <= {1'b0, tset_wdly} + 1'b1;
    end
  end

  wire traffic_slot = slot_valid && !slot_maint;
  wire slot_rd = traffic_slot && (slot_op == MDC_OP_RD);
  wire slot_wr = traffic_slot && ((slot_op == MDC_OP_WR) || (slot_op == MDC_OP_MWR));
  wire [DATA_W-1:0] data_left = (pwr_data_cnt_q != {DATA_W{1'b0}}) ?
      pwr_data_cnt_q - 1'b1 : {DATA_W{1'b0}};
  wire [DATA_W-1:0] data_load = slot_rd ? pwr_rd_time_q : pwr_wr_time_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pwr_data_cnt_q <= {DATA_W{1'b0}};
    else if ((slot_rd || slot_wr) && (data_load > data_left)) pwr_data_cnt_q <= data_load;
    else pwr_data_cnt_q <= data_left;
  end

  wire traffic_flight = traffic_slot || (pwr_data_cnt_q != {DATA_W{1'b0}});

  // Maintenance commands and requests leave the idle time running, so that
  // a refresh or ZQ calibration in idle time never holds off self-refresh.
  wire idle_restart = traffic_now || traffic_flight || cal_wake || seq_busy || !init_done;
  wire chan_quiet = !ref_mreq_valid && !cal_mreq_valid && (pif_idle || own_slot);

  // Entry is abandoned on any of these in the cycle they are seen, so that
  // no PREA, PDE or SRE is granted in that cycle.
  wire entry_block = wake_any || cal_mreq_valid || urgent_pend || !init_done;
  wire pd_abort = entry_block || ref_mreq_valid || !cfg_pd_en || !pd_lat_ok;
  wire sr_abort = entry_block || !cfg_sr_en;
  wire sr_prep_abort = sr_abort || !sr_lat_ok;

  // ==========================================================================
  // Idle time
  // ==========================================================================

  reg [IDLE_W-1:0] pwr_idle_cnt_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pwr_idle_cnt_q <= {IDLE_W{1'b0}};
    else if (idle_restart) pwr_idle_cnt_q <= {IDLE_W{1'b0}};
    else if (pwr_idle_cnt_q != {IDLE_W{1'b1}}) pwr_idle_cnt_q <= pwr_idle_cnt_q + 1'b1;
  end

  wire idle_ok = !idle_restart && chan_quiet && !urgent_pend;
  wire pd_go = cfg_pd_en && idle_ok && (pwr_idle_cnt_q >= cfg_pd_idle) && pd_lat_ok;
  wire sr_go = cfg_sr_en && idle_ok && (pwr_idle_cnt_q >= cfg_sr_idle) && sr_lat_ok;
  wire any_open = |sched_bank_open;

  // ==========================================================================
  // State machine
  // ==========================================================================

  reg [STATE_W-1:0] state_d;
  reg to_sr_d;

  always @(*) begin
    state_d = pwr_state_q;
    to_sr_d = pwr_to_sr_q;
    case (pwr_state_q)
      ST_ACTIVE: begin
        to_sr_d = 1'b0;
        if (sr_go) state_d = ST_SR_PREP;
        else if (pd_go) state_d = any_open ? ST_PD_PREA : ST_PD_ENTER;
      end

      // A command in the slot has gone out, whatever the abort terms say now
      ST_PD_PREA: begin
        if (own_slot) state_d = ST_PD_ENTER;
        else if (pd_abort) state_d = ST_ACTIVE;
      end

      ST_PD_ENTER: begin
        if (own_slot) state_d = ST_PD;
        else if (pd_abort) state_d = ST_ACTIVE;
      end

      ST_PD: begin
        if (wake_pd) begin
          state_d = ST_PD_EXIT;
          to_sr_d = 1'b0;
        end else if (sr_go) begin
          state_d = ST_PD_EXIT;
          to_sr_d = 1'b1;
        end
      end

      ST_PD_EXIT: begin
        if (wake_pd) to_sr_d = 1'b0;
        if (own_slot) state_d = (pwr_to_sr_q && !wake_pd) ? ST_SR_PREP : ST_ACTIVE;
      end

      ST_SR_PREP: begin
        if (sr_prep_abort) state_d = ST_ACTIVE;
        else if (ref_prep_done && !ref_mreq_valid) state_d = any_open ? ST_SR_PREA : ST_SR_ENTER;
      end

      ST_SR_PREA: begin
        if (own_slot) state_d = ST_SR_ENTER;
        else if (sr_prep_abort || ref_mreq_valid) state_d = ST_ACTIVE;
      end

      ST_SR_ENTER: begin
        if (own_slot) state_d = ST_SR;
        else if (sr_prep_abort || ref_mreq_valid) state_d = ST_ACTIVE;
      end

      ST_SR: begin
        if (wake_any) state_d = ST_SR_EXIT;
      end

      ST_SR_EXIT: begin
        if (own_slot) state_d = ST_ACTIVE;
      end

      default: state_d = ST_ACTIVE;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_state_q <= ST_ACTIVE;
      pwr_to_sr_q <= 1'b0;
    end else begin
      pwr_state_q <= state_d;
      pwr_to_sr_q <= to_sr_d;
    end
  end

  // ==========================================================================
  // Maintenance request
  // ==========================================================================

  reg req_on;
  reg req_gate;

  always @(*) begin
    req_on   = 1'b1;
    req_gate = 1'b0;
    mreq_op  = MDC_OP_NOP;
    case (pwr_state_q)
      ST_PD_PREA: begin
        mreq_op  = MDC_OP_PREA;
        req_gate = pd_abort;
      end
      ST_PD_ENTER: begin
        mreq_op  = MDC_OP_PDE;
        req_gate = pd_abort;
      end
      ST_PD_EXIT: mreq_op = MDC_OP_PDX;
      ST_SR_PREA: begin
        mreq_op  = MDC_OP_PREA;
        req_gate = sr_prep_abort || ref_mreq_valid;
      end
      ST_SR_ENTER: begin
        mreq_op  = MDC_OP_SRE;
        req_gate = sr_prep_abort || ref_mreq_valid;
      end
      ST_SR_EXIT: mreq_op = MDC_OP_SRX;
      default: req_on = 1'b0;
    endcase
  end

  wire req_exit = (pwr_state_q == ST_PD_EXIT) || (pwr_state_q == ST_SR_EXIT);

  // The request is masked while its command sits in the slot register
  assign mreq_valid = req_on && !req_gate && !own_slot;
  assign mreq_bank  = 4'd0;
  assign mreq_mra   = 8'd0;
  assign mreq_mrop  = 8'd0;
  assign mreq_force = 1'b1;
  assign mreq_banks = req_exit ? 16'd0 : 16'hFFFF;

  // ==========================================================================
  // Entry drop in the slot
  // ==========================================================================
  // The manager sees a rise of the urgency level one cycle after the port,
  // so an entry command picked in the cycle of the rise is already in the
  // slot when the rise is seen. The scheduler drops it on this term. It is
  // registered from the next state and the port's level, so that it holds
  // exactly the value of the same expression on the current terms and the
  // gate after the slot register has a flop at both inputs.
  function entry_forbidden;
    input [STATE_W-1:0] state;
    input pd_ok;
    input sr_ok;
    begin
      entry_forbidden = (((state == ST_PD_PREA) || (state == ST_PD_ENTER)) && !pd_ok) ||
          (((state == ST_SR_PREA) || (state == ST_SR_ENTER)) && !sr_ok);
    end
  endfunction

  reg pwr_entry_drop_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pwr_entry_drop_q <= 1'b0;
    else
      pwr_entry_drop_q <= entry_forbidden(
          state_d, level_pd_ok[urgency_level], level_sr_ok[urgency_level]
      );
  end

  assign entry_drop = pwr_entry_drop_q;

  // ==========================================================================
  // Refresh headroom
  // ==========================================================================
  // The window is set to POSTPONE+1, so the engine pays down to a debt of -1
  // (or its pull-in limit). A refresh that falls due between the end of the
  // headroom handshake and SRE then still leaves the debt at 0 or below.

  assign ref_prep_req = (pwr_state_q == ST_SR_PREP) || (pwr_state_q == ST_SR_PREA) ||
      (pwr_state_q == ST_SR_ENTER) || (pwr_state_q == ST_SR) || (pwr_state_q == ST_SR_EXIT);
  reg [7:0] pwr_prep_win_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pwr_prep_win_q <= 8'd1;
    else pwr_prep_win_q <= {4'd0, cfg_postpone} + 8'd1;
  end

  assign ref_prep_win = pwr_prep_win_q;

  // ==========================================================================
  // Status
  // ==========================================================================

  // The entry command's own slot cycle already counts as the new state
  wire slot_exit = slot_valid && ((slot_op == MDC_OP_PDX) || (slot_op == MDC_OP_SRX));
  wire slot_pde = own_slot && (pwr_state_q == ST_PD_ENTER);
  wire slot_sre = own_slot && (pwr_state_q == ST_SR_ENTER);
  reg [1:0] pwr_pstate_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pwr_pstate_q <= PSTATE_ACTIVE;
    else if (slot_pde) pwr_pstate_q <= PSTATE_PD;
    else if (slot_sre) pwr_pstate_q <= PSTATE_SR;
    else if (slot_exit) pwr_pstate_q <= PSTATE_ACTIVE;
  end

  assign st_pstate  = slot_pde ? PSTATE_PD : (slot_sre ? PSTATE_SR : pwr_pstate_q);

  // Traffic may be picked in the exit's own slot cycle, so that its first
  // command can follow the exit by tXP or tXSR of one cycle.
  assign pwr_hold   = (pwr_state_q != ST_ACTIVE) && !(req_exit && own_slot);
  assign pwr_active = (pwr_state_q == ST_ACTIVE);
  assign pwr_sr     = (pwr_state_q == ST_SR) || (pwr_state_q == ST_SR_EXIT);

  wire unused_bits = &{1'b0, cfg_ref0[31:4]};

endmodule
