// ============================================================================
// mdc_fsp_seq.v : frequency-change and initialization sequencer
// ============================================================================

module mdc_fsp_seq #(
    parameter NUM_CH = 2
) (
    clk,
    rst_n,
    cfg_ctrl,
    tset_active,
    tset_target,
    init_req,
    switch_req,
    switch_target,
    seq_ready,
    seq_busy,
    seq_swap,
    seq_swap_fsp,
    seq_init_done,
    seq_switch_done,
    seq_mr_idx,
    seq_mr_entry,
    seq_mr_count,
    seq_hold,
    seq_mreq_valid,
    seq_mreq_op,
    seq_mreq_bank,
    seq_mreq_mra,
    seq_mreq_mrop,
    seq_mreq_force,
    seq_mreq_banks,
    chan_slot_valid,
    chan_slot_maint,
    chan_slot_mreq,
    chan_idle,
    chan_tm_idle,
    seq_ref_prep,
    ref_prep_done,
    seq_train_req,
    seq_train_done,
    phy_init_req,
    phy_init_ack,
    phy_freq_req,
    phy_freq_fsp,
    phy_freq_ack,
    clkm_req,
    clkm_fsp,
    clkm_ack
);

  `include "mdc_defs.vh"
  `include "mdc_tset.vh"
  `include "mdc_regmap.vh"

  // ==========================================================================
  // Sizes and constants
  // ==========================================================================
  localparam WORD_W = 32;
  localparam MREQ_W = 2;
  localparam [MREQ_W-1:0] MREQ_SEQ = MDC_MREQ_SEQ;
  localparam MR_ENTRY_W = TS_MR_ADDR_LSB + TS_MR_ADDR_W;
  localparam FC_W = TS_TFC_W + 1;
  localparam [MDC_MRA_W-1:0] MR16_ADDR = 8'd16;
  localparam [TS_MRCNT_W-1:0] MR_ENTRIES_MAX = TSET_MR_ENTRIES;

  // Shortest swap to first command, in cycles. The timing engine needs the
  // slots empty for five cycles once the active copy has changed.
  localparam [FC_W-1:0] FC_MIN = 6;

  // Release ahead of the first command slot: hold, pick and slot registers,
  // and for initialization the late load as well
  localparam [FC_W-1:0] FC_LEAD_SWITCH = 2;
  localparam [FC_W-1:0] FC_LEAD_INIT = 3;

  // Sequence states, one-hot
  localparam STATE_W = 9;
  localparam ST_IDLE = 0;
  localparam ST_DRAIN = 1;
  localparam ST_CMD = 2;
  localparam ST_SETTLE = 3;
  localparam ST_PHY = 4;
  localparam ST_CLKM = 5;
  localparam ST_FC = 6;
  localparam ST_FINISH = 7;
  localparam ST_RECOVER = 8;

  // Command stream steps
  localparam STEP_W = 3;
  localparam [STEP_W-1:0] STEP_PREA = 3'd0;
  localparam [STEP_W-1:0] STEP_MR16_WR = 3'd1;
  localparam [STEP_W-1:0] STEP_MR_TABLE = 3'd2;
  localparam [STEP_W-1:0] STEP_MR16_OP = 3'd3;
  localparam [STEP_W-1:0] STEP_ZQS = 3'd4;
  localparam [STEP_W-1:0] STEP_ZQL = 3'd5;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  // Only a few fields of these buses are used here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [WORD_W-1:0] cfg_ctrl;
  input wire [TSET_W-1:0] tset_active;
  input wire [TSET_W-1:0] tset_target;
  /* verilator lint_on UNUSEDSIGNAL */

  input wire init_req;
  input wire switch_req;
  input wire [MDC_FSP_W-1:0] switch_target;
  output wire seq_ready;
  output wire seq_busy;
  output wire seq_swap;
  output wire [MDC_FSP_W-1:0] seq_swap_fsp;
  output wire seq_init_done;
  output wire seq_switch_done;
  output reg [NUM_CH*TSET_MR_IDX_W-1:0] seq_mr_idx;
  input wire [NUM_CH*MR_ENTRY_W-1:0] seq_mr_entry;
  input wire [TS_MRCNT_W-1:0] seq_mr_count;

  output wire [NUM_CH-1:0] seq_hold;
  output wire [NUM_CH-1:0] seq_mreq_valid;
  output wire [NUM_CH*MDC_OP_W-1:0] seq_mreq_op;
  output wire [NUM_CH*MDC_BANK_W-1:0] seq_mreq_bank;
  output wire [NUM_CH*MDC_MRA_W-1:0] seq_mreq_mra;
  output wire [NUM_CH*MDC_MROP_W-1:0] seq_mreq_mrop;
  output wire [NUM_CH-1:0] seq_mreq_force;
  output wire [NUM_CH*MDC_NUM_BANKS-1:0] seq_mreq_banks;
  input wire [NUM_CH-1:0] chan_slot_valid;
  input wire [NUM_CH-1:0] chan_slot_maint;
  input wire [NUM_CH*MREQ_W-1:0] chan_slot_mreq;
  input wire [NUM_CH-1:0] chan_idle;
  input wire [NUM_CH-1:0] chan_tm_idle;
  output wire [NUM_CH-1:0] seq_ref_prep;
  input wire [NUM_CH-1:0] ref_prep_done;
  output reg [NUM_CH-1:0] seq_train_req;
  input wire [NUM_CH-1:0] seq_train_done;

  output reg [NUM_CH-1:0] phy_init_req;
  input wire [NUM_CH-1:0] phy_init_ack;
  output reg [NUM_CH-1:0] phy_freq_req;
  output wire [NUM_CH*MDC_FSP_W-1:0] phy_freq_fsp;
  input wire [NUM_CH-1:0] phy_freq_ack;
  output reg clkm_req;
  output wire [MDC_FSP_W-1:0] clkm_fsp;
  input wire clkm_ack;

  // ==========================================================================
  // State
  // ==========================================================================
  reg [STATE_W-1:0] seq_state_q;
  reg [STATE_W-1:0] seq_state_d;
  reg seq_init_q;
  reg [MDC_FSP_W-1:0] seq_fsp_q;
  reg seq_dev_fsp_q;
  reg seq_hold_q;
  reg seq_prep_q;
  reg [NUM_CH-1:0] seq_idle_q;
  reg [NUM_CH-1:0] seq_tm_idle_q;
  reg seq_started_q;
  reg [NUM_CH-1:0] seq_done_q;
  reg [FC_W-1:0] seq_fc_cnt_q;
  reg seq_fc_first_q;
  reg seq_rec_sent_q;

  wire st_idle = seq_state_q[ST_IDLE];
  wire st_drain = seq_state_q[ST_DRAIN];
  wire st_cmd = seq_state_q[ST_CMD];
  wire st_settle = seq_state_q[ST_SETTLE];
  wire st_phy = seq_state_q[ST_PHY];
  wire st_clkm = seq_state_q[ST_CLKM];
  wire st_fc = seq_state_q[ST_FC];
  wire st_finish = seq_state_q[ST_FINISH];
  wire st_recover = seq_state_q[ST_RECOVER];

  // ==========================================================================
  // Timing-set fields
  // ==========================================================================
  wire [TS_TFC_W-1:0] tset_tfc_active = tset_active[TS_TFC_LSB+:TS_TFC_W];
  wire [TS_TFC_W-1:0] tset_tfc_target = tset_target[TS_TFC_LSB+:TS_TFC_W];
  wire cfg_train_en = cfg_ctrl[CTRL_TRAIN_EN];
  wire [MDC_FSP_W-1:0] cfg_boot_fsp = cfg_ctrl[CTRL_BOOT_FSP_LSB+:MDC_FSP_W];

  // An MRCNT above 16 acts as 16
  wire [TS_MRCNT_W-1:0] mr_count_eff = (seq_mr_count > MR_ENTRIES_MAX) ?
                                       MR_ENTRIES_MAX : seq_mr_count;

  // FSP-WR in OP[1:0] and FSP-OP in OP[3:2]
  wire dev_fsp_next = ~seq_dev_fsp_q;
  wire [MDC_MROP_W-1:0] mr16_first = seq_init_q ? {MDC_MROP_W{1'b0}} :
                                     {4'd0, 1'b0, seq_dev_fsp_q, 1'b0, dev_fsp_next};
  wire [MDC_MROP_W-1:0] mr16_last = seq_init_q ? {MDC_MROP_W{1'b0}} :
                                    {4'd0, 1'b0, dev_fsp_next, 1'b0, dev_fsp_next};

  // ==========================================================================
  // Command lists, one per channel
  // ==========================================================================
  // Each channel walks its own list and loads its next command once it sees
  // its current one in the slot register, so a channel never waits for the
  // other one. A switch starts both lists in one cycle, once both channels
  // are drained and every refresh engine has restored its headroom, so that
  // no channel opens its window while another still pays refreshes.
  // Initialization starts both lists together after tFC.
  wire cmd_go = st_cmd & ~seq_started_q & (seq_init_q | (&ref_prep_done & &seq_idle_q));
  wire [NUM_CH-1:0] cmd_last_sent;
  wire cmd_all_done = &(seq_done_q | cmd_last_sent);

  genvar ch;
  generate
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin : g_cmd
      reg [STEP_W-1:0] step_q;
      reg [MDC_OP_W-1:0] op_q;
      reg [MDC_MRA_W-1:0] mra_q;
      reg [MDC_MROP_W-1:0] mrop_q;
      reg pend_q;
      reg [TS_MRCNT_W-1:0] mr_left_q;

      reg [STEP_W-1:0] step_next;
      reg [MDC_OP_W-1:0] op_next;
      reg [MDC_MRA_W-1:0] mra_next;
      reg [MDC_MROP_W-1:0] mrop_next;
      reg take_entry;

      wire [TSET_MR_IDX_W-1:0] mr_idx = seq_mr_idx[ch*TSET_MR_IDX_W+:TSET_MR_IDX_W];
      wire [MR_ENTRY_W-1:0] mr_entry = seq_mr_entry[ch*MR_ENTRY_W+:MR_ENTRY_W];
      wire own_slot = chan_slot_valid[ch] & chan_slot_maint[ch] &
                      (chan_slot_mreq[ch*MREQ_W+:MREQ_W] == MREQ_SEQ);
      wire sent = pend_q & own_slot;
      wire last = (step_q == STEP_ZQL) | ((step_q == STEP_MR16_OP) & ~seq_init_q);
      wire entry_last = (mr_left_q == {{(TS_MRCNT_W - 1) {1'b0}}, 1'b1});

      assign cmd_last_sent[ch] = sent & last;

      // Next command
      always @(*) begin
        step_next  = step_q;
        op_next    = MDC_OP_MRW;
        mra_next   = MR16_ADDR;
        mrop_next  = mr16_last;
        take_entry = 1'b0;
        case (step_q)
          STEP_PREA: begin
            step_next = STEP_MR16_WR;
            mrop_next = mr16_first;
          end
          STEP_MR16_WR, STEP_MR_TABLE: begin
            if (mr_left_q != {TS_MRCNT_W{1'b0}}) begin
              step_next  = STEP_MR_TABLE;
              mra_next   = mr_entry[TS_MR_ADDR_LSB+:TS_MR_ADDR_W];
              mrop_next  = mr_entry[TS_MR_OP_LSB+:TS_MR_OP_W];
              take_entry = 1'b1;
            end else begin
              step_next = STEP_MR16_OP;
            end
          end
          // ZQS after the last MR16 of initialization, then ZQL
          default: begin
            step_next = (step_q == STEP_MR16_OP) ? STEP_ZQS : STEP_ZQL;
            op_next   = (step_q == STEP_MR16_OP) ? MDC_OP_ZQS : MDC_OP_ZQL;
            mra_next  = {MDC_MRA_W{1'b0}};
            mrop_next = {MDC_MROP_W{1'b0}};
          end
        endcase
      end

      // Command registers
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          step_q    <= STEP_PREA;
          op_q      <= MDC_OP_NOP;
          mra_q     <= {MDC_MRA_W{1'b0}};
          mrop_q    <= {MDC_MROP_W{1'b0}};
          pend_q    <= 1'b0;
          mr_left_q <= {TS_MRCNT_W{1'b0}};
        end else if (cmd_go) begin
          step_q    <= STEP_PREA;
          op_q      <= MDC_OP_PREA;
          mra_q     <= {MDC_MRA_W{1'b0}};
          mrop_q    <= {MDC_MROP_W{1'b0}};
          pend_q    <= 1'b1;
          mr_left_q <= mr_count_eff;
        end else if (sent & last) begin
          pend_q <= 1'b0;
        end else if (sent) begin
          step_q <= step_next;
          op_q   <= op_next;
          mra_q  <= mra_next;
          mrop_q <= mrop_next;
          if (take_entry) mr_left_q <= mr_left_q - 1'b1;
        end
      end

      // The table index is not reloaded at the start of a list. It returns
      // to 0 with the last entry, so every list begins at entry 0.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          seq_mr_idx[ch*TSET_MR_IDX_W+:TSET_MR_IDX_W] <= {TSET_MR_IDX_W{1'b0}};
        end else if (sent & take_entry) begin
          seq_mr_idx[ch*TSET_MR_IDX_W+:TSET_MR_IDX_W] <= entry_last ?
              {TSET_MR_IDX_W{1'b0}} : mr_idx + 1'b1;
        end
      end

      // The request is masked while its command sits in the slot register
      assign seq_mreq_valid[ch] = pend_q & ~own_slot;
      assign seq_mreq_op[ch*MDC_OP_W+:MDC_OP_W] = op_q;
      assign seq_mreq_mra[ch*MDC_MRA_W+:MDC_MRA_W] = mra_q;
      assign seq_mreq_mrop[ch*MDC_MROP_W+:MDC_MROP_W] = mrop_q;
    end
  endgenerate

  // ==========================================================================
  // Handshakes and retraining
  // ==========================================================================
  wire acks_low = ~|phy_freq_ack & ~clkm_ack & ~|phy_init_ack;
  wire recover_done = seq_rec_sent_q & ~|phy_init_req & ~|phy_init_ack;
  wire phy_done = ~|phy_freq_req & ~|phy_freq_ack;
  wire clkm_done = ~clkm_req & ~clkm_ack;
  wire [NUM_CH-1:0] train_left = seq_train_req & ~seq_train_done;

  // The swap is made in the cycle that first sees the clock-manager
  // acknowledge low, so that tFC starts counting at once.
  wire swap_now = st_clkm & clkm_done;

  // The tFC release counter holds the cycles left until the release, which
  // comes two cycles ahead of the first command slot allowed under the new
  // set. A switch loads it in the swap cycle from the committed target, and
  // initialization one cycle later from the active copy, because the
  // register block presents only the switch target early.
  wire [FC_W-1:0] tfc_target_wide = {1'b0, tset_tfc_target};
  wire [FC_W-1:0] tfc_active_wide = {1'b0, tset_tfc_active};
  wire [FC_W-1:0] fc_target_gap = (tfc_target_wide < FC_MIN) ? FC_MIN : tfc_target_wide;
  wire [FC_W-1:0] fc_active_gap = (tfc_active_wide < FC_MIN) ? FC_MIN : tfc_active_wide;
  wire fc_load_switch = swap_now & ~seq_init_q;
  wire fc_load_init = st_fc & seq_init_q & seq_fc_first_q;
  wire [FC_W-1:0] fc_now = fc_load_switch ? fc_target_gap - FC_LEAD_SWITCH :
                           fc_load_init ? fc_active_gap - FC_LEAD_INIT : seq_fc_cnt_q;
  wire fc_release = st_fc & (fc_now == {FC_W{1'b0}}) & ~|train_left;

  // The timing engine's idle flag is taken through a flop and qualified with
  // an empty slot, so that it stays off the slot-to-pick path. This costs one
  // cycle after the last constraint expires.
  wire [NUM_CH-1:0] tm_quiet = seq_tm_idle_q & ~chan_slot_valid;

  // ==========================================================================
  // Next state
  // ==========================================================================
  // The drain acts on the idle flags of the cycle before, which keeps the
  // channel's port-pending and idle terms out of this cycle. A flag is taken
  // only from a cycle with the hold up, so that a command picked just before
  // the hold is seen in flight.
  always @(*) begin
    seq_state_d = seq_state_q;
    case (1'b1)
      st_idle: begin
        if (init_req) begin
          seq_state_d = {{(STATE_W - 1) {1'b0}}, 1'b1} << ST_RECOVER;
        end else if (switch_req) begin
          seq_state_d = {{(STATE_W - 1) {1'b0}}, 1'b1} << ST_DRAIN;
        end
      end
      st_recover: begin
        if (recover_done & acks_low) seq_state_d = {{(STATE_W - 1) {1'b0}}, 1'b1} << ST_PHY;
      end
      st_drain: begin
        if (&seq_idle_q) seq_state_d = {{(STATE_W - 1) {1'b0}}, 1'b1} << ST_CMD;
      end
      st_cmd: begin
        if (cmd_all_done) begin
          seq_state_d = {{(STATE_W - 1) {1'b0}}, 1'b1} << ST_SETTLE;
        end
      end
      st_settle: begin
        // Initialization ends here once tZQLAT has passed
        if (seq_init_q) begin
          if (&tm_quiet) seq_state_d = {{(STATE_W - 1) {1'b0}}, 1'b1} << ST_FINISH;
        end else if (&tm_quiet & acks_low) begin
          seq_state_d = {{(STATE_W - 1) {1'b0}}, 1'b1} << ST_PHY;
        end
      end
      st_phy: begin
        if (phy_done) seq_state_d = {{(STATE_W - 1) {1'b0}}, 1'b1} << ST_CLKM;
      end
      st_clkm: begin
        if (clkm_done) seq_state_d = {{(STATE_W - 1) {1'b0}}, 1'b1} << ST_FC;
      end
      st_fc: begin
        if (fc_release) begin
          if (seq_init_q) begin
            seq_state_d = {{(STATE_W - 1) {1'b0}}, 1'b1} << ST_CMD;
          end else begin
            seq_state_d = {{(STATE_W - 1) {1'b0}}, 1'b1} << ST_FINISH;
          end
        end
      end
      default: begin
        seq_state_d = {{(STATE_W - 1) {1'b0}}, 1'b1} << ST_IDLE;
      end
    endcase
  end

  wire enter_phy = seq_state_d[ST_PHY] & ~st_phy;
  wire enter_clkm = seq_state_d[ST_CLKM] & ~st_clkm;
  wire enter_finish = seq_state_d[ST_FINISH] & ~st_finish;

  // ==========================================================================
  // Sequence registers
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state_q    <= {{(STATE_W - 1) {1'b0}}, 1'b1};
      seq_init_q     <= 1'b0;
      seq_fsp_q      <= {MDC_FSP_W{1'b0}};
      seq_dev_fsp_q  <= 1'b0;
      seq_hold_q     <= 1'b0;
      seq_prep_q     <= 1'b0;
      seq_fc_first_q <= 1'b0;
      seq_idle_q     <= {NUM_CH{1'b0}};
      seq_tm_idle_q  <= {NUM_CH{1'b0}};
    end else begin
      seq_fc_first_q <= swap_now;
      seq_idle_q     <= chan_idle & {NUM_CH{seq_hold_q}};
      seq_tm_idle_q  <= chan_tm_idle;

      seq_state_q    <= seq_state_d;

      if (st_idle & init_req) begin
        seq_init_q <= 1'b1;
        seq_fsp_q  <= cfg_boot_fsp;
      end else if (st_idle & switch_req) begin
        seq_init_q <= 1'b0;
        seq_fsp_q  <= switch_target;
      end

      if (st_idle & (init_req | switch_req)) begin
        seq_hold_q <= 1'b1;
      end else if (enter_finish) begin
        seq_hold_q <= 1'b0;
      end

      if (st_drain & seq_state_d[ST_CMD]) begin
        seq_prep_q <= 1'b1;
      end else if (enter_finish) begin
        seq_prep_q <= 1'b0;
      end

      // Initialization leaves the device in FSP 0, and each switch moves it
      // to the other slot.
      if (st_finish) begin
        seq_dev_fsp_q <= seq_init_q ? 1'b0 : dev_fsp_next;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_started_q <= 1'b0;
      seq_done_q    <= {NUM_CH{1'b0}};
    end else if (st_idle) begin
      seq_started_q <= 1'b0;
      seq_done_q    <= {NUM_CH{1'b0}};
    end else begin
      seq_started_q <= seq_started_q | cmd_go;
      seq_done_q    <= (seq_done_q | cmd_last_sent) & ~{NUM_CH{cmd_go}};
    end
  end

  // ==========================================================================
  // PHY and clock-manager handshakes
  // ==========================================================================
  // The recovery request rises once no acknowledge is left from before the
  // reset, and each channel drops it on its own acknowledge.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_init_req   <= {NUM_CH{1'b0}};
      seq_rec_sent_q <= 1'b0;
    end else begin
      if (st_recover & ~seq_rec_sent_q & acks_low) begin
        phy_init_req   <= {NUM_CH{1'b1}};
        seq_rec_sent_q <= 1'b1;
      end else begin
        phy_init_req <= phy_init_req & ~phy_init_ack;
        if (st_idle) seq_rec_sent_q <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_freq_req <= {NUM_CH{1'b0}};
      clkm_req     <= 1'b0;
    end else begin
      if (enter_phy) begin
        phy_freq_req <= {NUM_CH{1'b1}};
      end else begin
        phy_freq_req <= phy_freq_req & ~phy_freq_ack;
      end

      if (enter_clkm) begin
        clkm_req <= 1'b1;
      end else if (clkm_ack) begin
        clkm_req <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // tFC and retraining
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_fc_cnt_q  <= {FC_W{1'b0}};
      seq_train_req <= {NUM_CH{1'b0}};
    end else begin
      if (fc_now != {FC_W{1'b0}}) begin
        seq_fc_cnt_q <= fc_now - 1'b1;
      end else begin
        seq_fc_cnt_q <= {FC_W{1'b0}};
      end

      // Retraining is requested with the swap and runs alongside tFC
      if (swap_now & ~seq_init_q & cfg_train_en) begin
        seq_train_req <= {NUM_CH{1'b1}};
      end else begin
        seq_train_req <= seq_train_req & ~seq_train_done;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign seq_ready = st_idle;
  assign seq_busy = ~st_idle & ~seq_init_q;
  assign seq_swap = swap_now;
  assign seq_swap_fsp = seq_fsp_q;
  assign seq_init_done = st_finish & seq_init_q;
  assign seq_switch_done = st_finish & ~seq_init_q;

  assign seq_hold = {NUM_CH{seq_hold_q}};
  assign seq_ref_prep = {NUM_CH{seq_prep_q}};
  assign seq_mreq_bank = {NUM_CH * MDC_BANK_W{1'b0}};
  assign seq_mreq_force = {NUM_CH{1'b1}};
  assign seq_mreq_banks = {NUM_CH * MDC_NUM_BANKS{1'b1}};

  assign phy_freq_fsp = {NUM_CH{seq_fsp_q}};
  assign clkm_fsp = seq_fsp_q;

endmodule
