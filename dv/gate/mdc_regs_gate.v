// ============================================================================
// mdc_regs_gate.v : parameter shell around the mdc_regs netlist
// ============================================================================

module mdc_regs #(
    parameter NUM_CH = 2
) (
    clk,
    rst_n,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pprot,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    cfg_ctrl,
    cfg_amap0,
    cfg_amap1,
    cfg_amap_xor01,
    cfg_amap_xor23,
    cfg_txq,
    cfg_sched0,
    cfg_sched1,
    cfg_phy,
    cfg_ref0,
    cfg_ref1,
    cfg_ref_rate,
    cfg_pwr0,
    cfg_pwr1,
    cfg_cal0,
    cfg_cal1,
    cfg_maint_win,
    cfg_qos,
    tset_active,
    tset_swap,
    active_fsp,
    init_done,
    init_req,
    switch_req,
    switch_target,
    seq_ready,
    seq_busy,
    seq_swap,
    seq_swap_fsp,
    seq_init_done,
    seq_switch_done,
    tset_target,
    seq_mr_idx,
    seq_mr_entry,
    seq_mr_count,
    st_pstate,
    st_oos,
    st_train_busy,
    st_ref_unmet,
    st_prog_unmet,
    st_temp_code,
    ev_oos,
    ev_temp_high,
    ev_ref_unmet,
    ev_prog_unmet,
    ev_train_done,
    ev_decerr,
    ev_slverr,
    phy_cmd_valid,
    phy_cmd_op,
    irq
);

  `include "mdc_defs.vh"
  `include "mdc_tset.vh"
  `include "mdc_regmap.vh"

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam WORD_W = 32;
  localparam MR_ENTRY_W = TS_MR_ADDR_LSB + TS_MR_ADDR_W;
  localparam QOS_W = MDC_NUM_PORTS * WORD_W;
  localparam TEMP_W = 3;
  localparam PSTATE_W = 2;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [MDC_APB_ADDR_W-1:0] apb_paddr;
  input wire [WORD_W-1:0] apb_pwdata;
  input wire [WORD_W/8-1:0] apb_pstrb;
  input wire [2:0] apb_pprot;
  output wire [WORD_W-1:0] apb_prdata;
  output wire apb_pready;
  output wire apb_pslverr;

  output wire [WORD_W-1:0] cfg_ctrl;
  output wire [WORD_W-1:0] cfg_amap0;
  output wire [WORD_W-1:0] cfg_amap1;
  output wire [WORD_W-1:0] cfg_amap_xor01;
  output wire [WORD_W-1:0] cfg_amap_xor23;
  output wire [WORD_W-1:0] cfg_txq;
  output wire [WORD_W-1:0] cfg_sched0;
  output wire [WORD_W-1:0] cfg_sched1;
  output wire [WORD_W-1:0] cfg_phy;
  output wire [WORD_W-1:0] cfg_ref0;
  output wire [WORD_W-1:0] cfg_ref1;
  output wire [WORD_W-1:0] cfg_ref_rate;
  output wire [WORD_W-1:0] cfg_pwr0;
  output wire [WORD_W-1:0] cfg_pwr1;
  output wire [WORD_W-1:0] cfg_cal0;
  output wire [WORD_W-1:0] cfg_cal1;
  output wire [WORD_W-1:0] cfg_maint_win;
  output wire [QOS_W-1:0] cfg_qos;

  output wire [TSET_W-1:0] tset_active;
  output wire tset_swap;
  output wire [MDC_FSP_W-1:0] active_fsp;
  output wire init_done;

  output wire init_req;
  output wire switch_req;
  output wire [MDC_FSP_W-1:0] switch_target;
  input wire seq_ready;
  input wire seq_busy;
  input wire seq_swap;
  input wire [MDC_FSP_W-1:0] seq_swap_fsp;
  input wire seq_init_done;
  input wire seq_switch_done;
  output wire [TSET_W-1:0] tset_target;
  input wire [NUM_CH*TSET_MR_IDX_W-1:0] seq_mr_idx;
  output wire [NUM_CH*MR_ENTRY_W-1:0] seq_mr_entry;
  output wire [TS_MRCNT_W-1:0] seq_mr_count;

  input wire [NUM_CH*PSTATE_W-1:0] st_pstate;
  input wire [NUM_CH-1:0] st_oos;
  input wire [NUM_CH-1:0] st_train_busy;
  input wire [NUM_CH-1:0] st_ref_unmet;
  input wire [NUM_CH-1:0] st_prog_unmet;
  input wire [NUM_CH*TEMP_W-1:0] st_temp_code;
  input wire [NUM_CH-1:0] ev_oos;
  input wire [NUM_CH-1:0] ev_temp_high;
  input wire [NUM_CH-1:0] ev_ref_unmet;
  input wire [NUM_CH-1:0] ev_prog_unmet;
  input wire [NUM_CH-1:0] ev_train_done;
  input wire ev_decerr;
  input wire ev_slverr;

  input wire [NUM_CH-1:0] phy_cmd_valid;
  input wire [NUM_CH*MDC_OP_W-1:0] phy_cmd_op;

  output wire irq;

  // ==========================================================================
  // Netlist of the instance's parameter set
  // ==========================================================================
  // The netlist carries no parameters and is named by the values it was
  // synthesized with, so an instance with any other values stops the run.
  generate
    if (NUM_CH == 2) begin : g_netlist
      mdc_regs_netlist_NUM_CH_2 u_netlist (
          .clk            (clk),
          .rst_n          (rst_n),
          .apb_psel       (apb_psel),
          .apb_penable    (apb_penable),
          .apb_pwrite     (apb_pwrite),
          .apb_paddr      (apb_paddr),
          .apb_pwdata     (apb_pwdata),
          .apb_pstrb      (apb_pstrb),
          .apb_pprot      (apb_pprot),
          .apb_prdata     (apb_prdata),
          .apb_pready     (apb_pready),
          .apb_pslverr    (apb_pslverr),
          .cfg_ctrl       (cfg_ctrl),
          .cfg_amap0      (cfg_amap0),
          .cfg_amap1      (cfg_amap1),
          .cfg_amap_xor01 (cfg_amap_xor01),
          .cfg_amap_xor23 (cfg_amap_xor23),
          .cfg_txq        (cfg_txq),
          .cfg_sched0     (cfg_sched0),
          .cfg_sched1     (cfg_sched1),
          .cfg_phy        (cfg_phy),
          .cfg_ref0       (cfg_ref0),
          .cfg_ref1       (cfg_ref1),
          .cfg_ref_rate   (cfg_ref_rate),
          .cfg_pwr0       (cfg_pwr0),
          .cfg_pwr1       (cfg_pwr1),
          .cfg_cal0       (cfg_cal0),
          .cfg_cal1       (cfg_cal1),
          .cfg_maint_win  (cfg_maint_win),
          .cfg_qos        (cfg_qos),
          .tset_active    (tset_active),
          .tset_swap      (tset_swap),
          .active_fsp     (active_fsp),
          .init_done      (init_done),
          .init_req       (init_req),
          .switch_req     (switch_req),
          .switch_target  (switch_target),
          .seq_ready      (seq_ready),
          .seq_busy       (seq_busy),
          .seq_swap       (seq_swap),
          .seq_swap_fsp   (seq_swap_fsp),
          .seq_init_done  (seq_init_done),
          .seq_switch_done(seq_switch_done),
          .tset_target    (tset_target),
          .seq_mr_idx     (seq_mr_idx),
          .seq_mr_entry   (seq_mr_entry),
          .seq_mr_count   (seq_mr_count),
          .st_pstate      (st_pstate),
          .st_oos         (st_oos),
          .st_train_busy  (st_train_busy),
          .st_ref_unmet   (st_ref_unmet),
          .st_prog_unmet  (st_prog_unmet),
          .st_temp_code   (st_temp_code),
          .ev_oos         (ev_oos),
          .ev_temp_high   (ev_temp_high),
          .ev_ref_unmet   (ev_ref_unmet),
          .ev_prog_unmet  (ev_prog_unmet),
          .ev_train_done  (ev_train_done),
          .ev_decerr      (ev_decerr),
          .ev_slverr      (ev_slverr),
          .phy_cmd_valid  (phy_cmd_valid),
          .phy_cmd_op     (phy_cmd_op),
          .irq            (irq)
      );
    end else begin : g_no_netlist
      initial begin
        $display("FAIL no mdc_regs netlist has NUM_CH %0d", NUM_CH);
        $fatal(1);
      end
    end
  endgenerate

endmodule
