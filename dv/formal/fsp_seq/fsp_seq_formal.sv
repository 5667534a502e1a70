// ============================================================================
// fsp_seq_formal.sv : formal harness, no command during a frequency change
// ============================================================================

// The sequencer is composed with one abstract command slot per channel. A
// slot is loaded by a sequencer grant or by any other command, and the other
// commands stand for traffic and for the refresh engine. The sequencer sees
// its own command in the slot, as in the channel. Every other input of the
// sequencer is free, within the assumptions stated below.
module fsp_seq_formal #(
    parameter NUM_CH = 2
) (
    input wire              clk,
    input wire [      31:0] cfg_ctrl,
    input wire [      11:0] tfc_active_in,
    input wire [      11:0] tfc_target_in,
    input wire              init_req,
    input wire              switch_req,
    input wire [       1:0] switch_target,
    input wire [NUM_CH*16-1:0] seq_mr_entry,
    input wire [       4:0] seq_mr_count,
    input wire [NUM_CH-1:0] seq_mreq_grant,
    input wire [NUM_CH-1:0] chan_idle,
    input wire [NUM_CH-1:0] chan_tm_idle,
    input wire [NUM_CH-1:0] ref_prep_done,
    input wire [NUM_CH-1:0] seq_train_done,
    input wire [NUM_CH-1:0] phy_init_ack,
    input wire [NUM_CH-1:0] phy_freq_ack,
    input wire              clkm_ack,
    input wire [NUM_CH-1:0] other_pick
);

  `include "mdc_defs.vh"
  `include "mdc_tset.vh"

  // ==========================================================================
  // Timing sets with small free fields
  // ==========================================================================
  reg [TSET_W-1:0] tset_active;
  reg [TSET_W-1:0] tset_target;

  always @(*) begin
    tset_active = {TSET_W{1'b0}};
    tset_target = {TSET_W{1'b0}};
    tset_active[TS_TFC_LSB+:TS_TFC_W] = tfc_active_in;
    tset_target[TS_TFC_LSB+:TS_TFC_W] = tfc_target_in;
  end

  // ==========================================================================
  // Reset in the first cycle
  // ==========================================================================
  reg init_q = 1'b1;
  reg rst_n_q = 1'b0;

  always @(posedge clk) begin
    init_q  <= 1'b0;
    rst_n_q <= 1'b1;
  end

  wire                 rst_n = rst_n_q;

  // ==========================================================================
  // Sequencer and abstract slots
  // ==========================================================================
  wire                 seq_ready;
  wire                 seq_busy;
  wire                 seq_swap;
  wire [          1:0] seq_swap_fsp;
  wire                 seq_init_done;
  wire                 seq_switch_done;
  wire [ NUM_CH*4-1:0] seq_mr_idx;
  wire [   NUM_CH-1:0] seq_hold;
  wire [   NUM_CH-1:0] seq_mreq_valid;
  wire [ NUM_CH*5-1:0] seq_mreq_op;
  wire [ NUM_CH*4-1:0] seq_mreq_bank;
  wire [ NUM_CH*8-1:0] seq_mreq_mra;
  wire [ NUM_CH*8-1:0] seq_mreq_mrop;
  wire [   NUM_CH-1:0] seq_mreq_force;
  wire [NUM_CH*16-1:0] seq_mreq_banks;
  wire [   NUM_CH-1:0] seq_ref_prep;
  wire [   NUM_CH-1:0] seq_train_req;
  wire [   NUM_CH-1:0] phy_init_req;
  wire [   NUM_CH-1:0] phy_freq_req;
  wire [ NUM_CH*2-1:0] phy_freq_fsp;
  wire                 clkm_req;
  wire [          1:0] clkm_fsp;
  reg  [   NUM_CH-1:0] slot_q;
  reg  [   NUM_CH-1:0] slot_seq_q;
  wire [ NUM_CH*2-1:0] slot_mreq;

  mdc_fsp_seq #(
      .NUM_CH(NUM_CH)
  ) u_seq (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_ctrl         (cfg_ctrl),
      .tset_active      (tset_active),
      .tset_target      (tset_target),
      .init_req         (init_req),
      .switch_req       (switch_req),
      .switch_target    (switch_target),
      .seq_ready        (seq_ready),
      .seq_busy         (seq_busy),
      .seq_swap         (seq_swap),
      .seq_swap_fsp     (seq_swap_fsp),
      .seq_init_done    (seq_init_done),
      .seq_switch_done  (seq_switch_done),
      .seq_mr_idx       (seq_mr_idx),
      .seq_mr_entry     (seq_mr_entry),
      .seq_mr_count     (seq_mr_count),
      .seq_hold         (seq_hold),
      .seq_mreq_valid   (seq_mreq_valid),
      .seq_mreq_op      (seq_mreq_op),
      .seq_mreq_bank    (seq_mreq_bank),
      .seq_mreq_mra     (seq_mreq_mra),
      .seq_mreq_mrop    (seq_mreq_mrop),
      .seq_mreq_force   (seq_mreq_force),
      .seq_mreq_banks   (seq_mreq_banks),
      .chan_slot_valid  (slot_q),
      .chan_slot_maint  (slot_seq_q),
      .chan_slot_mreq   (slot_mreq),
      .chan_idle        (chan_idle),
      .chan_tm_idle     (chan_tm_idle),
      .seq_ref_prep     (seq_ref_prep),
      .ref_prep_done    (ref_prep_done),
      .seq_train_req    (seq_train_req),
      .seq_train_done   (seq_train_done),
      .phy_init_req     (phy_init_req),
      .phy_init_ack     (phy_init_ack),
      .phy_freq_req     (phy_freq_req),
      .phy_freq_fsp     (phy_freq_fsp),
      .phy_freq_ack     (phy_freq_ack),
      .clkm_req         (clkm_req),
      .clkm_fsp         (clkm_fsp),
      .clkm_ack         (clkm_ack)
  );

  // INIT_DONE as the register block sets it, without SKIP_INIT
  reg              init_done_q;
  always @(posedge clk) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
      slot_q      <= {NUM_CH{1'b0}};
      slot_seq_q  <= {NUM_CH{1'b0}};
    end else begin
      if (seq_init_done) init_done_q <= 1'b1;
      slot_q     <= (seq_mreq_valid & seq_mreq_grant) | other_pick;
      slot_seq_q <= seq_mreq_valid & seq_mreq_grant;
    end
  end

  // Other commands carry another requester's id or none
  genvar sc;
  generate
    for (sc = 0; sc < NUM_CH; sc = sc + 1) begin : g_slot
      assign slot_mreq[sc*2+:2] = slot_seq_q[sc] ? MDC_MREQ_SEQ : MDC_MREQ_REFRESH;
    end
  endgenerate

  // ==========================================================================
  // Assumptions
  // ==========================================================================
  reg              past_valid_q = 1'b0;
  reg              seq_ready_q;
  reg [NUM_CH-1:0] phy_freq_req_q;
  reg [NUM_CH-1:0] phy_freq_ack_q;
  reg [NUM_CH-1:0] phy_init_req_q;
  reg [NUM_CH-1:0] phy_init_ack_q;
  reg              clkm_req_q;
  reg              clkm_ack_q;
  reg [NUM_CH-1:0] prep_held_q;

  always @(posedge clk) begin
    past_valid_q   <= 1'b1;
    seq_ready_q    <= seq_ready;
    phy_freq_req_q <= phy_freq_req;
    phy_freq_ack_q <= phy_freq_ack;
    phy_init_req_q <= phy_init_req;
    phy_init_ack_q <= phy_init_ack;
    clkm_req_q     <= clkm_req;
    clkm_ack_q     <= clkm_ack;
    prep_held_q    <= seq_ref_prep & ref_prep_done;
  end

  integer ch;

  always @(*) begin
    if (init_q) assume (!rst_n);

    // Small timing values keep the counters short
    assume (tfc_active_in < 12'd4);
    assume (tfc_target_in < 12'd4);

    // The register block asks for initialization before INIT_DONE and for a
    // switch after it, one request at a time and only while seq_ready was high.
    assume (!(init_req && switch_req));
    if (init_req) assume (!init_done_q && past_valid_q && seq_ready_q);
    if (switch_req) assume (init_done_q && past_valid_q && seq_ready_q);

    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
      // The scheduler grants only a pending request, and never together
      // with another command
      if (seq_mreq_grant[ch]) assume (seq_mreq_valid[ch] && !other_pick[ch]);

      // An acknowledge rises only while its request is high. Its value after
      // reset is free, because the PHY is not reset with the block.
      if (past_valid_q && phy_freq_ack[ch] && !phy_freq_ack_q[ch]) assume (phy_freq_req_q[ch]);
      if (past_valid_q && phy_init_ack[ch] && !phy_init_ack_q[ch]) assume (phy_init_req_q[ch]);

      // The refresh engine keeps ref_prep_done high until the window ends
      if (prep_held_q[ch] && seq_ref_prep[ch]) assume (ref_prep_done[ch]);

      // Traffic runs after INIT_DONE while the hold is low. The refresh
      // engine runs after INIT_DONE at any time except between its done and
      // the end of the window. The calibration and power managers are taken
      // to follow the refresh rule.
      if (other_pick[ch]) begin
        assume (init_done_q);
        assume (!seq_hold[ch] || !(seq_ref_prep[ch] && ref_prep_done[ch]));
      end
    end

    if (past_valid_q && clkm_ack && !clkm_ack_q) assume (clkm_req_q);
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  a_no_cmd_in_freq_change :
  assert property (@(posedge clk) !rst_n || ((slot_q & (phy_freq_req | phy_freq_ack)) == 0));

  a_no_cmd_in_recovery :
  assert property (@(posedge clk) !rst_n || ((slot_q & (phy_init_req | phy_init_ack)) == 0));

  a_no_cmd_in_clock_change :
  assert property (@(posedge clk) !rst_n || !((clkm_req || clkm_ack) && (slot_q != 0)));

endmodule
