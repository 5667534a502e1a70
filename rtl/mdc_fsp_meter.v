// ============================================================================
// mdc_fsp_meter.v : set-point switch overhead counter
// ============================================================================

module mdc_fsp_meter #(
    parameter NUM_CH = 2
) (
    input wire clk,
    input wire rst_n,

    // Only a few fields of these buses are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [ 31:0] cfg_ctrl,
    input wire [511:0] tset_active,
    input wire [511:0] tset_target,
    /* verilator lint_on UNUSEDSIGNAL */

    // ------------------------------------------------------------------------
    // Sequencer events
    // ------------------------------------------------------------------------
    input wire switch_start,
    input wire swap,

    // ------------------------------------------------------------------------
    // Ports as seen by the devices, PHYs and clock manager
    // ------------------------------------------------------------------------
    input wire [  NUM_CH-1:0] phy_cmd_valid,
    input wire [NUM_CH*5-1:0] phy_cmd_op,
    input wire [  NUM_CH-1:0] phy_cmd_ap,
    input wire [  NUM_CH-1:0] phy_freq_req,
    input wire [  NUM_CH-1:0] phy_freq_ack,
    input wire [  NUM_CH-1:0] phy_train_start,
    input wire [  NUM_CH-1:0] phy_train_done,
    input wire [  NUM_CH-1:0] phy_upd_ack,
    input wire                clkm_req,
    input wire                clkm_ack,

    // ------------------------------------------------------------------------
    // Result
    // ------------------------------------------------------------------------
    output reg [15:0] switch_cycles
);

  `include "mdc_defs.vh"
  `include "mdc_tset.vh"
  `include "mdc_regmap.vh"

  localparam HOLD_W = 12;
  localparam CNT_W = 16;
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};
  localparam [HOLD_W-1:0] HOLD_ONE = 12'd1;

  // Hold classes
  localparam NUM_CLS = 17;
  localparam CLS_ACT = 0;
  localparam CLS_RD = 1;
  localparam CLS_RDA = 2;
  localparam CLS_WR = 3;
  localparam CLS_WRA = 4;
  localparam CLS_PRE = 5;
  localparam CLS_PREA = 6;
  localparam CLS_REFAB = 7;
  localparam CLS_REFPB = 8;
  localparam CLS_MRW = 9;
  localparam CLS_MRR = 10;
  localparam CLS_PDE = 11;
  localparam CLS_PDX = 12;
  localparam CLS_SRE = 13;
  localparam CLS_SRX = 14;
  localparam CLS_ZQS = 15;
  localparam CLS_ZQL = 16;

  function automatic [HOLD_W-1:0] max2;
    input [HOLD_W-1:0] a;
    input [HOLD_W-1:0] b;
    begin
      max2 = (a > b) ? a : b;
    end
  endfunction

  // ==========================================================================
  // Hold per command class
  // ==========================================================================
  // The swap cycle loads the classes from the committed target, which is the
  // copy that becomes active, so a command right after the swap is held by
  // the values of the new set.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TSET_W-1:0] set_src = swap ? tset_target : tset_active;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [HOLD_W-1:0] f_trcd = {4'd0, set_src[TS_TRCD_LSB+:TS_TRCD_W]};
  wire [HOLD_W-1:0] f_tras = {4'd0, set_src[TS_TRAS_LSB+:TS_TRAS_W]};
  wire [HOLD_W-1:0] f_trc = {4'd0, set_src[TS_TRC_LSB+:TS_TRC_W]};
  wire [HOLD_W-1:0] f_trppb = {4'd0, set_src[TS_TRPPB_LSB+:TS_TRPPB_W]};
  wire [HOLD_W-1:0] f_trpab = {4'd0, set_src[TS_TRPAB_LSB+:TS_TRPAB_W]};
  wire [HOLD_W-1:0] f_trrd = {4'd0, set_src[TS_TRRD_LSB+:TS_TRRD_W]};
  wire [HOLD_W-1:0] f_tfaw = {4'd0, set_src[TS_TFAW_LSB+:TS_TFAW_W]};
  wire [HOLD_W-1:0] f_tppd = {4'd0, set_src[TS_TPPD_LSB+:TS_TPPD_W]};
  wire [HOLD_W-1:0] f_tccdl = {4'd0, set_src[TS_TCCDL_LSB+:TS_TCCDL_W]};
  wire [HOLD_W-1:0] f_tccds = {4'd0, set_src[TS_TCCDS_LSB+:TS_TCCDS_W]};
  wire [HOLD_W-1:0] f_tccdmw = {4'd0, set_src[TS_TCCDMW_LSB+:TS_TCCDMW_W]};
  wire [HOLD_W-1:0] f_trtw = {4'd0, set_src[TS_TRTW_LSB+:TS_TRTW_W]};
  wire [HOLD_W-1:0] f_twtrl = {4'd0, set_src[TS_TWTRL_LSB+:TS_TWTRL_W]};
  wire [HOLD_W-1:0] f_twtrs = {4'd0, set_src[TS_TWTRS_LSB+:TS_TWTRS_W]};
  wire [HOLD_W-1:0] f_trtp = {4'd0, set_src[TS_TRTP_LSB+:TS_TRTP_W]};
  wire [HOLD_W-1:0] f_twtp = {4'd0, set_src[TS_TWTP_LSB+:TS_TWTP_W]};
  wire [HOLD_W-1:0] f_trdaact = {4'd0, set_src[TS_TRDAACT_LSB+:TS_TRDAACT_W]};
  wire [HOLD_W-1:0] f_twraact = {4'd0, set_src[TS_TWRAACT_LSB+:TS_TWRAACT_W]};
  wire [HOLD_W-1:0] f_tmrw = {4'd0, set_src[TS_TMRW_LSB+:TS_TMRW_W]};
  wire [HOLD_W-1:0] f_tmrd = {4'd0, set_src[TS_TMRD_LSB+:TS_TMRD_W]};
  wire [HOLD_W-1:0] f_trfcab = set_src[TS_TRFCAB_LSB+:TS_TRFCAB_W];
  wire [HOLD_W-1:0] f_trfcpb = set_src[TS_TRFCPB_LSB+:TS_TRFCPB_W];
  wire [HOLD_W-1:0] f_tpbr2pbr = {4'd0, set_src[TS_TPBR2PBR_LSB+:TS_TPBR2PBR_W]};
  wire [HOLD_W-1:0] f_tpbr2act = {4'd0, set_src[TS_TPBR2ACT_LSB+:TS_TPBR2ACT_W]};
  wire [HOLD_W-1:0] f_txp = {4'd0, set_src[TS_TXP_LSB+:TS_TXP_W]};
  wire [HOLD_W-1:0] f_tcke = {4'd0, set_src[TS_TCKE_LSB+:TS_TCKE_W]};
  wire [HOLD_W-1:0] f_tsr = {4'd0, set_src[TS_TSR_LSB+:TS_TSR_W]};
  wire [HOLD_W-1:0] f_txsr = set_src[TS_TXSR_LSB+:TS_TXSR_W];
  wire [HOLD_W-1:0] f_tzqlat = {4'd0, set_src[TS_TZQLAT_LSB+:TS_TZQLAT_W]};
  wire [HOLD_W-1:0] f_tzqcal = set_src[TS_TZQCAL_LSB+:TS_TZQCAL_W];
  wire [HOLD_W-1:0] f_wdly = {6'd0, set_src[TS_WDLY_LSB+:TS_WDLY_W]};
  wire [HOLD_W-1:0] f_rdly = {6'd0, set_src[TS_RDLY_LSB+:TS_RDLY_W]};
  wire [HOLD_W-1:0] f_rwin = {8'd0, set_src[TS_RWIN_LSB+:TS_RWIN_W]};
  wire [HOLD_W-1:0] f_caact = {10'd0, set_src[TS_CAACT_LSB+:TS_CAACT_W]};
  wire [HOLD_W-1:0] f_cacol = {10'd0, set_src[TS_CACOL_LSB+:TS_CACOL_W]};
  wire [HOLD_W-1:0] f_capre = {10'd0, set_src[TS_CAPRE_LSB+:TS_CAPRE_W]};
  wire [HOLD_W-1:0] f_caref = {10'd0, set_src[TS_CAREF_LSB+:TS_CAREF_W]};
  wire [HOLD_W-1:0] f_camr = {10'd0, set_src[TS_CAMR_LSB+:TS_CAMR_W]};
  wire [HOLD_W-1:0] f_caoth = {10'd0, set_src[TS_CAOTH_LSB+:TS_CAOTH_W]};
  wire refpb_faw = cfg_ctrl[CTRL_REFPB_FAW];

  // Read window and data terms
  wire [HOLD_W-1:0] rd_space = f_rwin + HOLD_ONE;
  wire [HOLD_W-1:0] rd_data = f_rdly + f_rwin + 12'd2;
  wire [HOLD_W-1:0] wr_data = f_wdly + 12'd2;

  reg [HOLD_W-1:0] cls_hold[0:NUM_CLS-1];
  reg [HOLD_W-1:0] cls_next[0:NUM_CLS-1];
  reg [HOLD_W-1:0] hold_rd;
  reg [HOLD_W-1:0] hold_wr;
  reg [HOLD_W-1:0] hold_mr;

  always @(*) begin
    hold_rd = max2(max2(max2(f_cacol, f_tccdl), max2(f_tccds, f_trtw)),
                   max2(max2(f_trtp, rd_space), max2(rd_data, HOLD_ONE)));
    hold_wr = max2(max2(max2(f_cacol, f_tccdl), max2(f_tccds, f_tccdmw)),
                   max2(max2(f_twtrl, f_twtrs), max2(max2(f_twtp, wr_data), HOLD_ONE)));
    hold_mr = max2(max2(f_camr, f_tmrw), max2(f_tmrd, HOLD_ONE));
    cls_next[CLS_ACT] = max2(max2(max2(f_caact, f_trcd), max2(f_tras, f_trc)),
                             max2(max2(f_trrd, f_tfaw), HOLD_ONE));
    cls_next[CLS_RD] = hold_rd;
    cls_next[CLS_RDA] = max2(hold_rd, f_trdaact);
    cls_next[CLS_WR] = hold_wr;
    cls_next[CLS_WRA] = max2(hold_wr, f_twraact);
    cls_next[CLS_PRE] = max2(max2(f_capre, f_trppb), max2(f_tppd, HOLD_ONE));
    cls_next[CLS_PREA] = max2(max2(f_capre, f_trpab), max2(f_tppd, HOLD_ONE));
    cls_next[CLS_REFAB] = max2(max2(f_caref, f_trfcab), HOLD_ONE);
    cls_next[CLS_REFPB] = max2(max2(max2(f_caref, f_trfcpb), max2(f_tpbr2pbr, f_tpbr2act)),
                               refpb_faw ? max2(max2(f_trrd, f_tfaw), HOLD_ONE) : HOLD_ONE);
    cls_next[CLS_MRW] = hold_mr;
    cls_next[CLS_MRR] = max2(hold_mr, max2(rd_space, rd_data));
    cls_next[CLS_PDE] = max2(max2(f_caoth, f_tcke), HOLD_ONE);
    cls_next[CLS_PDX] = max2(max2(f_caoth, f_txp), HOLD_ONE);
    cls_next[CLS_SRE] = max2(max2(f_caoth, f_tsr), HOLD_ONE);
    cls_next[CLS_SRX] = max2(max2(f_caoth, f_txsr), HOLD_ONE);
    cls_next[CLS_ZQS] = max2(max2(f_caoth, f_tzqcal), HOLD_ONE);
    cls_next[CLS_ZQL] = max2(max2(f_caoth, f_tzqlat), HOLD_ONE);
  end

  genvar k;
  generate
    for (k = 0; k < NUM_CLS; k = k + 1) begin : g_cls
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) cls_hold[k] <= HOLD_ONE;
        else cls_hold[k] <= cls_next[k];
      end
    end
  endgenerate

  // ==========================================================================
  // Command holds per channel
  // ==========================================================================
  reg [NUM_CH*HOLD_W-1:0] meter_hold_q;
  wire [NUM_CH-1:0] held;

  genvar ch;
  generate
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin : g_hold
      wire [4:0] op = phy_cmd_op[ch*5+:5];
      wire ap = phy_cmd_ap[ch];
      wire [HOLD_W-1:0] left = meter_hold_q[ch*HOLD_W+:HOLD_W];
      wire [HOLD_W-1:0] left_next = (left == {HOLD_W{1'b0}}) ? left : left - 1'b1;
      reg [HOLD_W-1:0] cmd_hold;

      always @(*) begin
        case (op)
          MDC_OP_ACT: cmd_hold = cls_hold[CLS_ACT];
          MDC_OP_RD: cmd_hold = ap ? cls_hold[CLS_RDA] : cls_hold[CLS_RD];
          MDC_OP_WR, MDC_OP_MWR: cmd_hold = ap ? cls_hold[CLS_WRA] : cls_hold[CLS_WR];
          MDC_OP_PRE: cmd_hold = cls_hold[CLS_PRE];
          MDC_OP_PREA: cmd_hold = cls_hold[CLS_PREA];
          MDC_OP_REFAB: cmd_hold = cls_hold[CLS_REFAB];
          MDC_OP_REFPB: cmd_hold = cls_hold[CLS_REFPB];
          MDC_OP_MRW: cmd_hold = cls_hold[CLS_MRW];
          MDC_OP_MRR: cmd_hold = cls_hold[CLS_MRR];
          MDC_OP_PDE: cmd_hold = cls_hold[CLS_PDE];
          MDC_OP_PDX: cmd_hold = cls_hold[CLS_PDX];
          MDC_OP_SRE: cmd_hold = cls_hold[CLS_SRE];
          MDC_OP_SRX: cmd_hold = cls_hold[CLS_SRX];
          MDC_OP_ZQS: cmd_hold = cls_hold[CLS_ZQS];
          MDC_OP_ZQL: cmd_hold = cls_hold[CLS_ZQL];
          default: cmd_hold = HOLD_ONE;
        endcase
      end

      // The cycle of the command itself is held, and the counter keeps the
      // cycles still held after it.
      wire [HOLD_W-1:0] cmd_left = cmd_hold - 1'b1;

      assign held[ch] = phy_cmd_valid[ch] || (left != {HOLD_W{1'b0}});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          meter_hold_q[ch*HOLD_W+:HOLD_W] <= {HOLD_W{1'b0}};
        end else if (phy_cmd_valid[ch] && (cmd_left > left_next)) begin
          meter_hold_q[ch*HOLD_W+:HOLD_W] <= cmd_left;
        end else begin
          meter_hold_q[ch*HOLD_W+:HOLD_W] <= left_next;
        end
      end
    end
  endgenerate

  // ==========================================================================
  // tFC cycles after the swap
  // ==========================================================================
  reg [HOLD_W-1:0] meter_fc_q;
  wire [HOLD_W-1:0] tfc_new = tset_target[TS_TFC_LSB+:TS_TFC_W];
  wire [HOLD_W-1:0] tfc_left = (tfc_new == {HOLD_W{1'b0}}) ? {HOLD_W{1'b0}} : tfc_new - 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) meter_fc_q <= {HOLD_W{1'b0}};
    else if (swap) meter_fc_q <= tfc_left;
    else if (meter_fc_q != {HOLD_W{1'b0}}) meter_fc_q <= meter_fc_q - 1'b1;
  end

  // ==========================================================================
  // Wait cycles and the count
  // ==========================================================================
  wire wait_now = |held || |(phy_freq_req ^ phy_freq_ack) || (clkm_req ^ clkm_ack) || swap ||
      (meter_fc_q != {HOLD_W{1'b0}}) || |(phy_train_start | phy_train_done | phy_upd_ack);

  reg meter_wait_q;
  reg meter_run_q;
  reg meter_swapped_q;
  reg [CNT_W-1:0] meter_cnt_q;

  wire [CNT_W-1:0] cnt_step = (meter_cnt_q == CNT_MAX) ? meter_cnt_q : meter_cnt_q + {15'd0, !wait_now};
  wire first_new = meter_run_q && meter_swapped_q && |phy_cmd_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meter_wait_q    <= 1'b0;
      meter_run_q     <= 1'b0;
      meter_swapped_q <= 1'b0;
      meter_cnt_q     <= {CNT_W{1'b0}};
      switch_cycles   <= {CNT_W{1'b0}};
    end else begin
      meter_wait_q <= wait_now;

      // The request reaches the sequencer one cycle after the APB access
      // that was accepted, so that cycle is counted here as well.
      if (switch_start) begin
        meter_run_q     <= 1'b1;
        meter_swapped_q <= 1'b0;
        meter_cnt_q     <= {15'd0, !meter_wait_q} + {15'd0, !wait_now};
      end else if (first_new) begin
        meter_run_q   <= 1'b0;
        switch_cycles <= meter_cnt_q;
      end else if (meter_run_q) begin
        meter_cnt_q <= cnt_step;
        if (swap) meter_swapped_q <= 1'b1;
      end
    end
  end

endmodule
