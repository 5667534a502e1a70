// ============================================================================
// mdc_fsp_seq_chk.sv : frequency-change handshake and command slot checker
// ============================================================================

module mdc_fsp_seq_chk #(
    parameter int NUM_CH = 2
) (
    input logic                clk,
    input logic                rst_n,
    input logic [  NUM_CH-1:0] phy_cmd_valid,
    input logic [  NUM_CH-1:0] phy_init_req,
    input logic [  NUM_CH-1:0] phy_init_ack,
    input logic [  NUM_CH-1:0] phy_freq_req,
    input logic [NUM_CH*2-1:0] phy_freq_fsp,
    input logic [  NUM_CH-1:0] phy_freq_ack,
    input logic                clkm_req,
    input logic [         1:0] clkm_fsp,
    input logic                clkm_ack,
    input logic                seq_swap,
    input logic [  NUM_CH-1:0] seq_hold,
    input logic [  NUM_CH-1:0] seq_mreq_valid,
    input logic [NUM_CH*5-1:0] seq_mreq_op,
    input logic [NUM_CH*8-1:0] seq_mreq_mra,
    input logic [NUM_CH*8-1:0] seq_mreq_mrop,
    input logic [  NUM_CH-1:0] seq_ref_prep,
    input logic [  NUM_CH-1:0] ref_prep_done,
    input logic [  NUM_CH-1:0] chan_slot_valid,
    input logic [  NUM_CH-1:0] chan_slot_maint,
    input logic [NUM_CH*2-1:0] chan_slot_mreq,
    input logic [NUM_CH*5-1:0] phy_cmd_op,
    input logic [NUM_CH*8-1:0] phy_cmd_mra,
    input logic [NUM_CH*8-1:0] phy_cmd_mrop,
    input logic                cfg_ref_pb,
    input logic [  NUM_CH-1:0] ref_join_ok
);

  // ==========================================================================
  // Command slot during the handshakes
  // ==========================================================================
  a_no_cmd_in_freq_change :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phy_cmd_valid & (phy_freq_req | phy_freq_ack)) == '0)
  else $error("command on a slot while phy_freq_req or phy_freq_ack is high");

  a_no_cmd_in_clock_change :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((clkm_req || clkm_ack) && (phy_cmd_valid != '0)))
  else $error("command on a slot during the clock-manager handshake");

  // ==========================================================================
  // Four-phase handshakes
  // ==========================================================================
  a_freq_req_together :
  assert property (@(posedge clk) disable iff (!rst_n) (phy_freq_req != '0) && ($past(
      phy_freq_req
  ) == '0) |-> (phy_freq_req == '1))
  else $error("phy_freq_req not raised on every channel in one cycle");

  a_clkm_after_phy :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      clkm_req
  ) |-> (phy_freq_req == '0) && (phy_freq_ack == '0))
  else $error("clkm_req raised before both PHY handshakes finished");

  a_no_cmd_in_recovery :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phy_cmd_valid & (phy_init_req | phy_init_ack)) == '0)
  else $error("command on a slot while phy_init_req or phy_init_ack is high");

  a_init_req_together :
  assert property (@(posedge clk) disable iff (!rst_n) (phy_init_req != '0) && ($past(
      phy_init_req
  ) == '0) |-> (phy_init_req == '1) && (phy_init_ack == '0) && (phy_freq_ack == '0) && !clkm_ack)
  else $error("phy_init_req not raised together, or raised with an acknowledge high");

  a_freq_after_recovery :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      phy_freq_req[0]
  ) |-> (phy_init_req == '0) && (phy_init_ack == '0))
  else $error("frequency handshake during the recovery handshake");

  a_clkm_rise_ack_low :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(clkm_req) |-> !clkm_ack)
  else $error("clkm_req raised while clkm_ack is still high");

  a_clkm_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) clkm_req && !clkm_ack |=> clkm_req)
  else $error("clkm_req dropped before clkm_ack");

  // Span from a rise of the request seen after reset to the fall of the
  // acknowledge. A reset ends the span, so the target can move under an
  // acknowledge that the reset left high.
  logic clkm_req_q;
  logic clkm_span_q;
  logic clkm_rise;

  assign clkm_rise = clkm_req && !clkm_req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clkm_req_q  <= 1'b0;
      clkm_span_q <= 1'b0;
    end else begin
      clkm_req_q  <= clkm_req;
      clkm_span_q <= clkm_rise || (clkm_span_q && (clkm_req || clkm_ack));
    end
  end

  a_clkm_fsp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      clkm_span_q && !clkm_rise && (clkm_req || clkm_ack) |-> $stable(
      clkm_fsp
  ))
  else $error("clkm_fsp changed during the handshake");

  a_swap_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) seq_swap |=> !seq_swap)
  else $error("seq_swap longer than one cycle");

  a_swap_after_handshakes :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_swap |-> !clkm_req && !clkm_ack && (phy_freq_req == '0) && (phy_freq_ack == '0))
  else $error("swap during a handshake");

  // ==========================================================================
  // All-bank refresh in step (Interface Specification, section 12.7)
  // ==========================================================================
  // A REFAB granted while every channel could join is on every slot in the
  // same cycle. The join state is sampled in the cycle before the grant,
  // because each channel sees the join term of the other through a register.
  // This is the internal form of the rule, conditioned on the engines' own
  // join terms. The testbench checks the same rule from the ports.
  logic [NUM_CH-1:0] slot_refab;
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_refab
    assign slot_refab[ch] = phy_cmd_valid[ch] && (phy_cmd_op[ch*5+:5] == 5'd7);
  end

  if (NUM_CH > 1) begin : g_step
    a_refab_in_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(!cfg_ref_pb && (ref_join_ok == '1), 2) && (slot_refab != '0) |-> (slot_refab == '1))
    else $error("REFAB on one channel alone while every channel could join (slots %b)", slot_refab);
  end

  // ==========================================================================
  // Switch window against refresh headroom (section 13.1)
  // ==========================================================================
  // The sequencer's command in a slot register stands for its grant. A
  // switch window opens with the first switch PREA on any channel and lasts
  // while the refresh preparation is up. No channel may refresh inside it,
  // which fails if one channel opens its window while another one still pays
  // its headroom.
  logic [NUM_CH-1:0] seq_slot;
  logic [NUM_CH-1:0] slot_ref;
  logic              switch_open;
  logic              switch_open_q;

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_slot
    assign seq_slot[ch] = chan_slot_valid[ch] && chan_slot_maint[ch] &&
        (chan_slot_mreq[ch*2+:2] == 2'd3);
    assign slot_ref[ch] = phy_cmd_valid[ch] && ((phy_cmd_op[ch*5+:5] == 5'd7) ||
        (phy_cmd_op[ch*5+:5] == 5'd8));
  end

  assign switch_open = (seq_ref_prep != '0) &&
      (switch_open_q || ((seq_slot & seq_ref_prep) != '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) switch_open_q <= 1'b0;
    else switch_open_q <= switch_open;
  end

  a_switch_no_refresh :
  assert property (@(posedge clk) disable iff (!rst_n) switch_open |-> (slot_ref == '0))
  else $error("refresh on slots %b inside the window of a switch", slot_ref);

  c_switch_open :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(switch_open));

  // ==========================================================================
  // Per channel
  // ==========================================================================
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_ch
    a_init_req_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        phy_init_req[ch] && !phy_init_ack[ch] |=> phy_init_req[ch])
    else $error("phy_init_req dropped before phy_init_ack");

    a_freq_rise_ack_low :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        phy_freq_req[ch]
    ) |-> !phy_freq_ack[ch])
    else $error("phy_freq_req raised while phy_freq_ack is still high");

    a_freq_req_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        phy_freq_req[ch] && !phy_freq_ack[ch] |=> phy_freq_req[ch])
    else $error("phy_freq_req dropped before phy_freq_ack");

    // Handshake span, as for clkm_fsp
    logic freq_req_q;
    logic freq_span_q;
    logic freq_rise;

    assign freq_rise = phy_freq_req[ch] && !freq_req_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        freq_req_q  <= 1'b0;
        freq_span_q <= 1'b0;
      end else begin
        freq_req_q  <= phy_freq_req[ch];
        freq_span_q <= freq_rise || (freq_span_q && (phy_freq_req[ch] || phy_freq_ack[ch]));
      end
    end

    a_freq_fsp_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        freq_span_q && !freq_rise && (phy_freq_req[ch] || phy_freq_ack[ch]) |-> $stable(
        phy_freq_fsp[ch*2+:2]
    ))
    else $error("phy_freq_fsp changed during the handshake");

    a_hold_in_freq_change :
    assert property (@(posedge clk) disable iff (!rst_n) phy_freq_req[ch] |-> seq_hold[ch])
    else $error("traffic not held during the frequency-change handshake");

    a_mreq_under_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        seq_mreq_valid[ch] |-> seq_hold[ch] && !phy_freq_req[ch] && !phy_freq_ack[ch])
    else $error("sequencer request outside its hold or during the handshake");

    a_mreq_held_until_issued :
    assert property (@(posedge clk) disable iff (!rst_n)
        seq_mreq_valid[ch] |=> seq_slot[ch] || (seq_mreq_valid[ch] && $stable(
        seq_mreq_op[ch*5+:5]
    ) && $stable(
        seq_mreq_mra[ch*8+:8]
    ) && $stable(
        seq_mreq_mrop[ch*8+:8]
    )))
    else $error("sequencer request changed before it was issued");

    a_slot_with_request :
    assert property (@(posedge clk) disable iff (!rst_n)
        seq_slot[ch] |-> $past(
        seq_mreq_valid[ch]
    ) && (phy_cmd_op[ch*5+:5] == $past(
        seq_mreq_op[ch*5+:5]
    )) && (phy_cmd_mra[ch*8+:8] == $past(
        seq_mreq_mra[ch*8+:8]
    )) && (phy_cmd_mrop[ch*8+:8] == $past(
        seq_mreq_mrop[ch*8+:8]
    )))
    else $error("sequencer command in the slot without its request");

    a_mask_in_slot :
    assert property (@(posedge clk) disable iff (!rst_n) seq_slot[ch] |-> !seq_mreq_valid[ch])
    else $error("sequencer request held while its command was in the slot");

    // A switch PREA is requested only once every channel has restored its
    // headroom
    a_prea_after_headroom :
    assert property (@(posedge clk) disable iff (!rst_n)
        seq_mreq_valid[ch] && (seq_mreq_op[ch*5+:5] == 5'd6) && seq_ref_prep[ch] |->
        (ref_prep_done == '1))
    else $error("switch PREA requested with headroom restored only on %b", ref_prep_done);
  end

endmodule

// The unit testbench instantiates the checker itself and has no mdc_top
`ifndef MDC_FSP_SEQ_UNIT
bind mdc_top mdc_fsp_seq_chk #(
    .NUM_CH(NUM_CH)
) u_fsp_seq_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .phy_cmd_valid (phy_cmd_valid),
    .phy_init_req  (phy_init_req),
    .phy_init_ack  (phy_init_ack),
    .phy_freq_req  (phy_freq_req),
    .phy_freq_fsp  (phy_freq_fsp),
    .phy_freq_ack  (phy_freq_ack),
    .clkm_req      (clkm_req),
    .clkm_fsp      (clkm_fsp),
    .clkm_ack      (clkm_ack),
    .seq_swap      (seq_swap),
    .seq_hold      (seq_hold),
    .seq_mreq_valid(seq_mreq_valid),
    .seq_mreq_op   (seq_mreq_op),
    .seq_mreq_mra  (seq_mreq_mra),
    .seq_mreq_mrop (seq_mreq_mrop),
    .seq_ref_prep  (seq_ref_prep),
    .ref_prep_done (ref_prep_done),
    .chan_slot_valid(chan_slot_valid),
    .chan_slot_maint(chan_slot_maint),
    .chan_slot_mreq(chan_slot_mreq),
    .phy_cmd_op    (phy_cmd_op),
    .phy_cmd_mra   (phy_cmd_mra),
    .phy_cmd_mrop  (phy_cmd_mrop),
    .cfg_ref_pb    (cfg_ctrl[6]),
    .ref_join_ok   (ref_join_ok)
);
`endif
