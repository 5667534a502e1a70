// ============================================================================
// mdc_regs_chk.sv : register block protocol and invariant checker
// ============================================================================

module mdc_regs_chk #(
    parameter int NUM_SETS = 4,
    parameter int SET_BITS = 512,
    parameter int MR_BITS  = 256
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         apb_psel,
    input logic                         apb_penable,
    input logic                         apb_pwrite,
    input logic [                 11:0] apb_paddr,
    input logic [                 31:0] apb_pwdata,
    input logic [                  3:0] apb_pstrb,
    input logic [                 31:0] apb_prdata,
    input logic                         apb_pready,
    input logic                         apb_pslverr,
    input logic [         SET_BITS-1:0] tset_active,
    input logic                         tset_swap,
    input logic                         init_done,
    input logic                         init_req,
    input logic                         switch_req,
    input logic [                  1:0] switch_target,
    input logic                         seq_ready,
    input logic                         seq_busy,
    input logic                         regs_init_busy_q,
    input logic                         regs_switch_run_q,
    input logic                         regs_switch_live,
    input logic                         regs_init_live,
    input logic [                  1:0] regs_init_fsp_q,
    input logic [         NUM_SETS-1:0] regs_held_q,
    input logic [         NUM_SETS-1:0] regs_commit_now,
    input logic [NUM_SETS*SET_BITS-1:0] regs_shadow_q,
    input logic [ NUM_SETS*MR_BITS-1:0] regs_shadow_mr_q,
    input logic [NUM_SETS*SET_BITS-1:0] regs_commit_q,
    input logic [ NUM_SETS*MR_BITS-1:0] regs_commit_mr_q
);

  // --------------------------------------------------------------------------
  // APB4 slave
  // --------------------------------------------------------------------------
  a_ready_in_access :
  assert property (@(posedge clk) apb_pready |-> apb_psel && apb_penable)
  else $error("apb_pready outside an access phase");

  a_slverr_with_ready :
  assert property (@(posedge clk) apb_pslverr |-> apb_pready)
  else $error("apb_pslverr without apb_pready");

  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !apb_pready)
  else $error("apb_pready high during reset");

  a_rdata_stable_in_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_psel && apb_penable && !apb_pready |=> $stable(
      apb_prdata
  ))
  else $error("apb_prdata changed during a wait state");

  a_wait_only_when_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_psel && apb_penable && !apb_pready |-> apb_pwrite && (regs_held_q != '0))
  else $error("wait state without a held commit");

  // The master side is checked too, because the setup-phase capture of the
  // address and read data relies on it.
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_psel && !apb_penable |=> apb_psel && apb_penable)
  else $error("APB setup phase not followed by an access phase");

  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      apb_penable
  ) |-> $past(
      apb_psel && !apb_penable
  ))
  else $error("APB access phase without a setup phase");

  a_master_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_psel && !(apb_penable && apb_pready) |=>
          $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ) && (!apb_pwrite || ($stable(
      apb_pwdata
  ) && $stable(
      apb_pstrb
  ))))
  else $error("APB master changed the transfer before it completed");

  // --------------------------------------------------------------------------
  // Active copy and sequencer requests
  // --------------------------------------------------------------------------
  a_active_with_swap :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(tset_active) |-> tset_swap)
  else $error("tset_active changed without tset_swap");

  a_switch_req_legal :
  assert property (@(posedge clk) disable iff (!rst_n) switch_req |-> $past(
      seq_ready && init_done && !seq_busy
  ))
  else $error("switch_req issued while the sequencer could not take it");

  a_switch_req_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) switch_req |=> !switch_req)
  else $error("switch_req longer than one cycle");

  a_init_req_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) init_req |=> !init_req)
  else $error("init_req longer than one cycle");

  a_init_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(regs_init_busy_q && init_done))
  else $error("INIT_BUSY and INIT_DONE both set");

  a_target_stable :
  assert property (@(posedge clk) disable iff (!rst_n) regs_switch_run_q && $past(
      regs_switch_run_q
  ) |-> $stable(
      switch_target
  ))
  else $error("switch_target changed during a switch");

  // --------------------------------------------------------------------------
  // Commit and hold
  // --------------------------------------------------------------------------
  a_held_is_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      (regs_held_q & ~(NUM_SETS'(1) << switch_target) &
       ~(regs_init_busy_q ? NUM_SETS'(1) << regs_init_fsp_q : '0)) == '0)
  else $error("a commit is held for a set that is neither switch target nor boot set");

  a_held_in_sequence :
  assert property (@(posedge clk) disable iff (!rst_n) regs_held_q != '0 |-> $past(
      regs_switch_live || regs_init_live
  ))
  else $error("a commit is held outside a switch or initialization");

  a_commit_only_on_commit :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      regs_commit_q
  ) || $changed(
      regs_commit_mr_q
  ) |-> $past(
      regs_commit_now != '0
  ))
  else $error("a committed copy changed without a commit");

  for (genvar s = 0; s < NUM_SETS; s++) begin : g_set
    a_shadow_frozen :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        regs_held_q[s]
    ) |-> $stable(
        regs_shadow_q[s*SET_BITS+:SET_BITS]
    ) && $stable(
        regs_shadow_mr_q[s*MR_BITS+:MR_BITS]
    ))
    else $error("shadow of set %0d written while its commit is held", s);

    a_no_commit_while_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        regs_held_q[s] && (regs_switch_live || regs_init_live) |-> !regs_commit_now[s])
    else $error("set %0d committed while its commit is held", s);
  end

endmodule

bind mdc_regs mdc_regs_chk #(
    .NUM_SETS(NUM_SETS),
    .SET_BITS(TSET_W),
    .MR_BITS (TSET_MR_ENTRIES * MR_ENTRY_W)
) u_regs_chk (
    .*,
    .regs_shadow_q   (u_tset.regs_shadow_q),
    .regs_shadow_mr_q(u_tset.regs_shadow_mr_q),
    .regs_commit_q   (u_tset.regs_commit_q),
    .regs_commit_mr_q(u_tset.regs_commit_mr_q)
);
