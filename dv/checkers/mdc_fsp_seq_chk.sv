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
    input logic [  NUM_CH-1:0] seq_mreq_grant,
    input logic [NUM_CH*5-1:0] phy_cmd_op,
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

  a_clkm_fsp_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (clkm_req || clkm_ack) && $past(
      clkm_req || clkm_ack
  ) |-> $stable(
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

    a_freq_fsp_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        (phy_freq_req[ch] || phy_freq_ack[ch]) && $past(
        phy_freq_req[ch] || phy_freq_ack[ch]
    ) |-> $stable(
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

    a_mreq_held_until_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
        seq_mreq_valid[ch] && !seq_mreq_grant[ch] |=> seq_mreq_valid[ch] &&
        $stable(
        seq_mreq_op[ch*5+:5]
    ) && $stable(
        seq_mreq_mra[ch*8+:8]
    ) && $stable(
        seq_mreq_mrop[ch*8+:8]
    ))
    else $error("sequencer request changed before its grant");

    a_grant_with_request :
    assert property (@(posedge clk) disable iff (!rst_n) seq_mreq_grant[ch] |-> seq_mreq_valid[ch])
    else $error("sequencer grant without a request");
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
    .seq_mreq_grant(seq_mreq_grant),
    .phy_cmd_op    (phy_cmd_op),
    .cfg_ref_pb    (cfg_ctrl[6]),
    .ref_join_ok   (ref_join_ok)
);
`endif
