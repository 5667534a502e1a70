// ============================================================================
// mdc_timing_derive.v : derived spacing table of the timing engine
// ============================================================================

module mdc_timing_derive #(
    parameter CNT_W = 12,
    parameter SET_W = 512
) (
    clk,
    tset_active,
    cfg_bank16,
    cfg_refpb_faw,
    tm_load_q,
    tm_long_q,
    tm_bank16_q,
    tm_refpb_faw_q
);

  `include "mdc_tset.vh"
  `include "mdc_timing.vh"

  localparam LOAD_W = TM_NUM_LOADS * CNT_W;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;

  // The data-path, refresh-interval and mode-register words belong to other
  // units
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SET_W-1:0] tset_active;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire cfg_bank16;
  input wire cfg_refpb_faw;

  output reg [LOAD_W-1:0] tm_load_q;
  output reg [TM_NUM_LOADS-1:0] tm_long_q;
  output reg tm_bank16_q;
  output reg tm_refpb_faw_q;

  localparam [31:0] CNT_MAX = (32'd1 << CNT_W) - 32'd1;
  localparam [CNT_W-1:0] CNT_ZERO = {CNT_W{1'b0}};
  localparam [CNT_W-1:0] CNT_ONE = {{(CNT_W - 1) {1'b0}}, 1'b1};

  // ==========================================================================
  // Field helpers
  // ==========================================================================

  // Spacing minus one, clamped to the counter range
  function [CNT_W-1:0] spacing_m1;
    input [11:0] spacing;
    reg [31:0] value;
    begin
      value = (spacing == 12'd0) ? 32'd0 : {20'd0, spacing} - 32'd1;
      if (value > CNT_MAX) value = CNT_MAX;
      spacing_m1 = value[CNT_W-1:0];
    end
  endfunction

  function [CNT_W-1:0] max_value;
    input [CNT_W-1:0] a;
    input [CNT_W-1:0] b;
    begin
      max_value = (a > b) ? a : b;
    end
  endfunction

  // ==========================================================================
  // Set fields
  // ==========================================================================

  wire [11:0] ts_trcd = {4'd0, tset_active[TS_TRCD_LSB+:TS_TRCD_W]};
  wire [11:0] ts_tras = {4'd0, tset_active[TS_TRAS_LSB+:TS_TRAS_W]};
  wire [11:0] ts_trc = {4'd0, tset_active[TS_TRC_LSB+:TS_TRC_W]};
  wire [11:0] ts_trppb = {4'd0, tset_active[TS_TRPPB_LSB+:TS_TRPPB_W]};
  wire [11:0] ts_trpab = {4'd0, tset_active[TS_TRPAB_LSB+:TS_TRPAB_W]};
  wire [11:0] ts_trrd = {4'd0, tset_active[TS_TRRD_LSB+:TS_TRRD_W]};
  wire [11:0] ts_tfaw = {4'd0, tset_active[TS_TFAW_LSB+:TS_TFAW_W]};
  wire [11:0] ts_tppd = {4'd0, tset_active[TS_TPPD_LSB+:TS_TPPD_W]};
  wire [11:0] ts_tccdl = {4'd0, tset_active[TS_TCCDL_LSB+:TS_TCCDL_W]};
  wire [11:0] ts_tccds = {4'd0, tset_active[TS_TCCDS_LSB+:TS_TCCDS_W]};
  wire [11:0] ts_tccdmw = {4'd0, tset_active[TS_TCCDMW_LSB+:TS_TCCDMW_W]};
  wire [11:0] ts_trtw = {4'd0, tset_active[TS_TRTW_LSB+:TS_TRTW_W]};
  wire [11:0] ts_twtrl = {4'd0, tset_active[TS_TWTRL_LSB+:TS_TWTRL_W]};
  wire [11:0] ts_twtrs = {4'd0, tset_active[TS_TWTRS_LSB+:TS_TWTRS_W]};
  wire [11:0] ts_trtp = {4'd0, tset_active[TS_TRTP_LSB+:TS_TRTP_W]};
  wire [11:0] ts_twtp = {4'd0, tset_active[TS_TWTP_LSB+:TS_TWTP_W]};
  wire [11:0] ts_trdaact = {4'd0, tset_active[TS_TRDAACT_LSB+:TS_TRDAACT_W]};
  wire [11:0] ts_twraact = {4'd0, tset_active[TS_TWRAACT_LSB+:TS_TWRAACT_W]};
  wire [11:0] ts_tmrw = {4'd0, tset_active[TS_TMRW_LSB+:TS_TMRW_W]};
  wire [11:0] ts_tmrd = {4'd0, tset_active[TS_TMRD_LSB+:TS_TMRD_W]};
  wire [11:0] ts_trfcab = tset_active[TS_TRFCAB_LSB+:TS_TRFCAB_W];
  wire [11:0] ts_trfcpb = tset_active[TS_TRFCPB_LSB+:TS_TRFCPB_W];
  wire [11:0] ts_tpbr2pbr = {4'd0, tset_active[TS_TPBR2PBR_LSB+:TS_TPBR2PBR_W]};
  wire [11:0] ts_tpbr2act = {4'd0, tset_active[TS_TPBR2ACT_LSB+:TS_TPBR2ACT_W]};
  wire [11:0] ts_txp = {4'd0, tset_active[TS_TXP_LSB+:TS_TXP_W]};
  wire [11:0] ts_tcke = {4'd0, tset_active[TS_TCKE_LSB+:TS_TCKE_W]};
  wire [11:0] ts_tsr = {4'd0, tset_active[TS_TSR_LSB+:TS_TSR_W]};
  wire [11:0] ts_txsr = tset_active[TS_TXSR_LSB+:TS_TXSR_W];
  wire [11:0] ts_tzqlat = {4'd0, tset_active[TS_TZQLAT_LSB+:TS_TZQLAT_W]};
  wire [11:0] ts_tzqcal = tset_active[TS_TZQCAL_LSB+:TS_TZQCAL_W];
  wire [11:0] ts_caact = {10'd0, tset_active[TS_CAACT_LSB+:TS_CAACT_W]};
  wire [11:0] ts_cacol = {10'd0, tset_active[TS_CACOL_LSB+:TS_CACOL_W]};
  wire [11:0] ts_capre = {10'd0, tset_active[TS_CAPRE_LSB+:TS_CAPRE_W]};
  wire [11:0] ts_caref = {10'd0, tset_active[TS_CAREF_LSB+:TS_CAREF_W]};
  wire [11:0] ts_camr = {10'd0, tset_active[TS_CAMR_LSB+:TS_CAMR_W]};
  wire [11:0] ts_caoth = {10'd0, tset_active[TS_CAOTH_LSB+:TS_CAOTH_W]};
  wire [11:0] ts_rwin = {8'd0, tset_active[TS_RWIN_LSB+:TS_RWIN_W]};

  // ==========================================================================
  // Load values
  // ==========================================================================

  wire [CNT_W-1:0] trrd_m1 = spacing_m1(ts_trrd);
  wire [CNT_W-1:0] faw_trrd_m1 = cfg_refpb_faw ? trrd_m1 : CNT_ZERO;
  wire [CNT_W-1:0] caoth_m1 = spacing_m1(ts_caoth);
  reg [LOAD_W-1:0] load_d;
  reg [TM_NUM_LOADS-1:0] long_d;
  integer entry;

  always @(*) begin
    load_d[TM_TRCD*CNT_W+:CNT_W]      = spacing_m1(ts_trcd);
    load_d[TM_TRAS*CNT_W+:CNT_W]      = spacing_m1(ts_tras);
    load_d[TM_TRC*CNT_W+:CNT_W]       = spacing_m1(ts_trc);
    load_d[TM_TRPPB*CNT_W+:CNT_W]     = spacing_m1(ts_trppb);
    load_d[TM_TRPAB*CNT_W+:CNT_W]     = spacing_m1(ts_trpab);
    load_d[TM_TRRD*CNT_W+:CNT_W]      = trrd_m1;
    load_d[TM_TFAW*CNT_W+:CNT_W]      = spacing_m1(ts_tfaw);
    load_d[TM_TPPD*CNT_W+:CNT_W]      = spacing_m1(ts_tppd);
    load_d[TM_TCCDL*CNT_W+:CNT_W]     = spacing_m1(ts_tccdl);
    load_d[TM_TCCDS*CNT_W+:CNT_W]     = spacing_m1(ts_tccds);
    load_d[TM_TCCDMW*CNT_W+:CNT_W]    = spacing_m1(ts_tccdmw);
    load_d[TM_TRTW*CNT_W+:CNT_W]      = spacing_m1(ts_trtw);
    load_d[TM_TWTRL*CNT_W+:CNT_W]     = spacing_m1(ts_twtrl);
    load_d[TM_TWTRS*CNT_W+:CNT_W]     = spacing_m1(ts_twtrs);
    load_d[TM_TRTP*CNT_W+:CNT_W]      = spacing_m1(ts_trtp);
    load_d[TM_TWTP*CNT_W+:CNT_W]      = spacing_m1(ts_twtp);
    load_d[TM_RDA_PRE*CNT_W+:CNT_W]   = max_value(spacing_m1(ts_trtp), spacing_m1(ts_trdaact));
    load_d[TM_WRA_PRE*CNT_W+:CNT_W]   = max_value(spacing_m1(ts_twtp), spacing_m1(ts_twraact));
    load_d[TM_TRDAACT*CNT_W+:CNT_W]   = spacing_m1(ts_trdaact);
    load_d[TM_TWRAACT*CNT_W+:CNT_W]   = spacing_m1(ts_twraact);
    load_d[TM_TMRW*CNT_W+:CNT_W]      = spacing_m1(ts_tmrw);
    load_d[TM_TMRD*CNT_W+:CNT_W]      = spacing_m1(ts_tmrd);
    load_d[TM_TRFCPB*CNT_W+:CNT_W]    = spacing_m1(ts_trfcpb);
    load_d[TM_TPBR2PBR*CNT_W+:CNT_W]  = spacing_m1(ts_tpbr2pbr);
    load_d[TM_FAR_ACT*CNT_W+:CNT_W]   = max_value(spacing_m1(ts_tpbr2act), faw_trrd_m1);
    load_d[TM_FAR_REFPB*CNT_W+:CNT_W] = max_value(spacing_m1(ts_tpbr2pbr), faw_trrd_m1);
    load_d[TM_TCKE*CNT_W+:CNT_W]      = spacing_m1(ts_tcke);
    load_d[TM_TSR*CNT_W+:CNT_W]       = spacing_m1(ts_tsr);
    load_d[TM_TZQCAL*CNT_W+:CNT_W]    = spacing_m1(ts_tzqcal);
    load_d[TM_CAACT*CNT_W+:CNT_W]     = spacing_m1(ts_caact);
    load_d[TM_CACOL*CNT_W+:CNT_W]     = spacing_m1(ts_cacol);
    load_d[TM_CAPRE*CNT_W+:CNT_W]     = spacing_m1(ts_capre);
    load_d[TM_CAREF*CNT_W+:CNT_W]     = spacing_m1(ts_caref);
    load_d[TM_CAMR*CNT_W+:CNT_W]      = spacing_m1(ts_camr);
    load_d[TM_CAOTH*CNT_W+:CNT_W]     = caoth_m1;
    load_d[TM_REFAB_ALL*CNT_W+:CNT_W] = max_value(spacing_m1(ts_caref), spacing_m1(ts_trfcab));
    load_d[TM_PDX_ALL*CNT_W+:CNT_W]   = max_value(caoth_m1, spacing_m1(ts_txp));
    load_d[TM_SRX_ALL*CNT_W+:CNT_W]   = max_value(caoth_m1, spacing_m1(ts_txsr));
    load_d[TM_ZQL_ALL*CNT_W+:CNT_W]   = max_value(caoth_m1, spacing_m1(ts_tzqlat));
    load_d[TM_RD_GAP*CNT_W+:CNT_W]    = max_value(spacing_m1(ts_rwin + 12'd1), CNT_ONE);

    // A spacing of two or more leaves a nonzero load value
    for (entry = 0; entry < TM_NUM_LOADS; entry = entry + 1) begin
      long_d[entry] = (load_d[entry*CNT_W+:CNT_W] != CNT_ZERO);
    end
  end

  // ==========================================================================
  // Derived stage
  // ==========================================================================

  // The stage has no reset. It reloads on every clock, reset included, so it
  // holds the active set from the first cycle after reset and takes up a new
  // set one cycle after the swap.
  always @(posedge clk) begin
    tm_load_q      <= load_d;
    tm_long_q      <= long_d;
    tm_bank16_q    <= cfg_bank16;
    tm_refpb_faw_q <= cfg_refpb_faw;
  end

endmodule
