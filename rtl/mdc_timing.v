// ============================================================================
// mdc_timing.v : bank timing engine
// ============================================================================

module mdc_timing #(
    parameter CNT_W = 12,
    parameter SET_W = 512
) (
    input  wire              clk,
    input  wire              rst_n,

    // Timing set and configuration
    // The swap pulse is only checked in the bound checker, because the
    // switch sequence keeps the slot empty while the derived set takes up
    // the new set.
    input  wire [SET_W-1:0]  tset_active,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire              tset_swap,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire              cfg_bank16,
    input  wire              cfg_refpb_faw,

    // Slot broadcast
    input  wire              slot_valid,
    input  wire [4:0]        slot_op,
    input  wire [3:0]        slot_bank,
    input  wire              slot_ap,

    // Legality for the next cycle
    output wire [15:0]       tm_act_ok,
    output wire [15:0]       tm_rd_ok,
    output wire [15:0]       tm_wr_ok,
    output wire [15:0]       tm_mwr_ok,
    output wire [15:0]       tm_pre_ok,
    output wire [15:0]       tm_refpb_ok,
    output wire              tm_prea_ok,
    output wire              tm_refab_ok,
    output wire              tm_mrw_ok,
    output wire              tm_mrr_ok,
    output wire              tm_pde_ok,
    output wire              tm_pdx_ok,
    output wire              tm_sre_ok,
    output wire              tm_srx_ok,
    output wire              tm_zqs_ok,
    output wire              tm_zql_ok,
    output wire              tm_idle
);

`include "mdc_defs.vh"
`include "mdc_timing.vh"

  localparam NUM_PAIRS = MDC_NUM_BANKS / 2;
  localparam PAIR_W = MDC_BANK_W - 1;
  localparam LOAD_W = TM_NUM_LOADS * CNT_W;
  localparam [CNT_W-1:0] CNT_ZERO = {CNT_W{1'b0}};

  // ==========================================================================
  // Derived set
  // ==========================================================================

  wire [LOAD_W-1:0]       tm_load;
  wire [TM_NUM_LOADS-1:0] tm_long;
  wire                    tm_bank16_q;
  wire                    tm_refpb_faw_q;

  mdc_timing_derive #(
      .CNT_W(CNT_W),
      .SET_W(SET_W)
  ) u_derive (
      .clk           (clk),
      .tset_active   (tset_active),
      .cfg_bank16    (cfg_bank16),
      .cfg_refpb_faw (cfg_refpb_faw),
      .tm_load_q     (tm_load),
      .tm_long_q     (tm_long),
      .tm_bank16_q   (tm_bank16_q),
      .tm_refpb_faw_q(tm_refpb_faw_q)
  );

  wire [CNT_W-1:0] ld_trppb = tm_load[TM_TRPPB*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_trpab = tm_load[TM_TRPAB*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_trrd = tm_load[TM_TRRD*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_tfaw = tm_load[TM_TFAW*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_tccdl = tm_load[TM_TCCDL*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_tccds = tm_load[TM_TCCDS*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_trtw = tm_load[TM_TRTW*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_twtrl = tm_load[TM_TWTRL*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_twtrs = tm_load[TM_TWTRS*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_trdaact = tm_load[TM_TRDAACT*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_twraact = tm_load[TM_TWRAACT*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_tmrw = tm_load[TM_TMRW*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_tmrd = tm_load[TM_TMRD*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_trfcpb = tm_load[TM_TRFCPB*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_tpbr2pbr = tm_load[TM_TPBR2PBR*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_far_refpb = tm_load[TM_FAR_REFPB*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_tcke = tm_load[TM_TCKE*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_tsr = tm_load[TM_TSR*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_tzqcal = tm_load[TM_TZQCAL*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_caact = tm_load[TM_CAACT*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_cacol = tm_load[TM_CACOL*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_capre = tm_load[TM_CAPRE*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_caref = tm_load[TM_CAREF*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_camr = tm_load[TM_CAMR*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_caoth = tm_load[TM_CAOTH*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_refab_all = tm_load[TM_REFAB_ALL*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_pdx_all = tm_load[TM_PDX_ALL*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_srx_all = tm_load[TM_SRX_ALL*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_zql_all = tm_load[TM_ZQL_ALL*CNT_W+:CNT_W];

  // ==========================================================================
  // Slot decode
  // ==========================================================================

  wire slot_act = slot_valid && (slot_op == MDC_OP_ACT);
  wire slot_rd = slot_valid && (slot_op == MDC_OP_RD);
  wire slot_wr = slot_valid && ((slot_op == MDC_OP_WR) || (slot_op == MDC_OP_MWR));
  wire slot_pre = slot_valid && (slot_op == MDC_OP_PRE);
  wire slot_prea = slot_valid && (slot_op == MDC_OP_PREA);
  wire slot_refab = slot_valid && (slot_op == MDC_OP_REFAB);
  wire slot_refpb = slot_valid && (slot_op == MDC_OP_REFPB);
  wire slot_mr = slot_valid && ((slot_op == MDC_OP_MRW) || (slot_op == MDC_OP_MRR));
  wire slot_pde = slot_valid && (slot_op == MDC_OP_PDE);
  wire slot_pdx = slot_valid && (slot_op == MDC_OP_PDX);
  wire slot_sre = slot_valid && (slot_op == MDC_OP_SRE);
  wire slot_srx = slot_valid && (slot_op == MDC_OP_SRX);
  wire slot_zqs = slot_valid && (slot_op == MDC_OP_ZQS);
  wire slot_zql = slot_valid && (slot_op == MDC_OP_ZQL);
  wire slot_rda = slot_rd && slot_ap;
  wire slot_wra = slot_wr && slot_ap;
  wire slot_push = slot_act || (slot_refpb && tm_refpb_faw_q);
  wire [MDC_BG_W-1:0] slot_group = slot_bank[MDC_BANK_W-1:MDC_BANK_W-MDC_BG_W];
  wire [PAIR_W-1:0] slot_pair = slot_bank[PAIR_W-1:0];

  // ==========================================================================
  // Power-down and self-refresh state
  // ==========================================================================

  reg  tm_pd_q;
  reg  tm_sr_q;
  wire pd_now = slot_pde || (tm_pd_q && !slot_pdx);
  wire sr_now = slot_sre || (tm_sr_q && !slot_srx);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tm_pd_q <= 1'b0;
      tm_sr_q <= 1'b0;
    end else begin
      tm_pd_q <= pd_now;
      tm_sr_q <= sr_now;
    end
  end

  // ==========================================================================
  // Channel counters
  // ==========================================================================

  reg  [CNT_W-1:0] all_load;
  wire [CNT_W-1:0] nonmr_load = slot_mr ? ld_tmrd : CNT_ZERO;
  wire [CNT_W-1:0] mr_load = slot_mr ? ld_tmrw : CNT_ZERO;
  reg  [CNT_W-1:0] refab_load;
  reg  [CNT_W-1:0] sre_load;
  wire [CNT_W-1:0] pdx_load = slot_pde ? ld_tcke : CNT_ZERO;
  wire [CNT_W-1:0] srx_load = slot_sre ? ld_tsr : CNT_ZERO;
  wire [CNT_W-1:0] zql_load = slot_zqs ? ld_tzqcal : CNT_ZERO;

  // Command bus occupancy and any-command spacings
  always @(*) begin
    all_load = CNT_ZERO;
    if (slot_act) all_load = ld_caact;
    if (slot_rd || slot_wr) all_load = ld_cacol;
    if (slot_pre || slot_prea) all_load = ld_capre;
    if (slot_refab) all_load = ld_refab_all;
    if (slot_refpb) all_load = ld_caref;
    if (slot_mr) all_load = ld_camr;
    if (slot_pde || slot_sre || slot_zqs) all_load = ld_caoth;
    if (slot_pdx) all_load = ld_pdx_all;
    if (slot_srx) all_load = ld_srx_all;
    if (slot_zql) all_load = ld_zql_all;
  end

  always @(*) begin
    refab_load = CNT_ZERO;
    if (slot_pre) refab_load = ld_trppb;
    if (slot_prea) refab_load = ld_trpab;
    if (slot_rda) refab_load = ld_trdaact;
    if (slot_wra) refab_load = ld_twraact;
    if (slot_refpb) refab_load = ld_trfcpb;
  end

  always @(*) begin
    sre_load = CNT_ZERO;
    if (slot_pre) sre_load = ld_trppb;
    if (slot_prea) sre_load = ld_trpab;
    if (slot_rda) sre_load = ld_trdaact;
    if (slot_wra) sre_load = ld_twraact;
  end

  localparam NUM_CHAN_CNT = 8;
  localparam CH_ALL = 0;
  localparam CH_NONMR = 1;
  localparam CH_MR = 2;
  localparam CH_REFAB = 3;
  localparam CH_SRE = 4;
  localparam CH_PDX = 5;
  localparam CH_SRX = 6;
  localparam CH_ZQL = 7;

  wire [NUM_CHAN_CNT*CNT_W-1:0] chan_load = {
    zql_load, srx_load, pdx_load, sre_load, refab_load, mr_load, nonmr_load, all_load
  };
  wire [NUM_CHAN_CNT-1:0] chan_ready;
  wire [NUM_CHAN_CNT-1:0] chan_drained;

  genvar channel;
  generate
    for (channel = 0; channel < NUM_CHAN_CNT; channel = channel + 1) begin : g_chan
      mdc_timing_cnt #(
          .CNT_W(CNT_W)
      ) u_cnt (
          .clk       (clk),
          .rst_n     (rst_n),
          .load_value(chan_load[channel*CNT_W+:CNT_W]),
          .ready     (chan_ready[channel]),
          .drained   (chan_drained[channel])
      );
    end
  endgenerate

  wire base_ready = chan_ready[CH_ALL] && chan_ready[CH_NONMR];

  // ==========================================================================
  // Four-activate window
  // ==========================================================================

  wire faw_ok;
  wire faw_drained;

  mdc_timing_faw #(
      .CNT_W(CNT_W)
  ) u_faw (
      .clk        (clk),
      .rst_n      (rst_n),
      .tfaw_load  (ld_tfaw),
      .slot_push  (slot_push),
      .faw_ok     (faw_ok),
      .faw_drained(faw_drained)
  );

  // ==========================================================================
  // Slot masks shared by every command
  // ==========================================================================

  // A slot command whose spacing to the next cycle exceeds one cycle masks
  // the commands it constrains. In power-down or self-refresh only the exit
  // is legal, and an entry in the slot closes every other command.
  wire any_mask = (slot_act && tm_long[TM_CAACT]) ||
                  ((slot_rd || slot_wr) && tm_long[TM_CACOL]) ||
                  ((slot_pre || slot_prea) && tm_long[TM_CAPRE]) ||
                  (slot_refab && tm_long[TM_REFAB_ALL]) ||
                  (slot_refpb && tm_long[TM_CAREF]) ||
                  (slot_mr && tm_long[TM_CAMR]) ||
                  ((slot_pde || slot_sre || slot_zqs) && tm_long[TM_CAOTH]) ||
                  (slot_pdx && tm_long[TM_PDX_ALL]) ||
                  (slot_srx && tm_long[TM_SRX_ALL]) ||
                  (slot_zql && tm_long[TM_ZQL_ALL]);
  wire mrd_mask = slot_mr && tm_long[TM_TMRD];
  wire pd_mask = slot_pde || (tm_pd_q && !slot_pdx);
  wire sr_mask = slot_sre || (tm_sr_q && !slot_srx);
  wire base_mask = any_mask || mrd_mask || pd_mask || sr_mask;

  // ==========================================================================
  // Bank-group counters
  // ==========================================================================

  wire [MDC_NUM_BGS-1:0] rd_group_ready;
  wire [MDC_NUM_BGS-1:0] wr_group_ready;
  wire [MDC_NUM_BGS-1:0] rd_group_drained;
  wire [MDC_NUM_BGS-1:0] wr_group_drained;
  wire [MDC_NUM_BGS-1:0] rd_group_mask;
  wire [MDC_NUM_BGS-1:0] wr_group_mask;

  genvar group;
  generate
    for (group = 0; group < MDC_NUM_BGS; group = group + 1) begin : g_group
      localparam [MDC_BG_W-1:0] GROUP_ID = group;
      wire same_group = !tm_bank16_q && (slot_group == GROUP_ID);
      reg [CNT_W-1:0] rd_load;
      reg [CNT_W-1:0] wr_load;

      always @(*) begin
        rd_load = CNT_ZERO;
        wr_load = CNT_ZERO;
        if (slot_rd) begin
          rd_load = same_group ? ld_tccdl : ld_tccds;
          wr_load = ld_trtw;
        end
        if (slot_wr) begin
          rd_load = same_group ? ld_twtrl : ld_twtrs;
          wr_load = same_group ? ld_tccdl : ld_tccds;
        end
      end

      mdc_timing_cnt #(
          .CNT_W(CNT_W)
      ) u_rd_cnt (
          .clk       (clk),
          .rst_n     (rst_n),
          .load_value(rd_load),
          .ready     (rd_group_ready[group]),
          .drained   (rd_group_drained[group])
      );

      mdc_timing_cnt #(
          .CNT_W(CNT_W)
      ) u_wr_cnt (
          .clk       (clk),
          .rst_n     (rst_n),
          .load_value(wr_load),
          .ready     (wr_group_ready[group]),
          .drained   (wr_group_drained[group])
      );

      assign rd_group_mask[group] = (slot_rd && same_group && tm_long[TM_TCCDL]) ||
                                    (slot_rd && !same_group && tm_long[TM_TCCDS]) ||
                                    (slot_wr && same_group && tm_long[TM_TWTRL]) ||
                                    (slot_wr && !same_group && tm_long[TM_TWTRS]);
      assign wr_group_mask[group] = (slot_wr && same_group && tm_long[TM_TCCDL]) ||
                                    (slot_wr && !same_group && tm_long[TM_TCCDS]) ||
                                    (slot_rd && tm_long[TM_TRTW]);
    end
  endgenerate

  // ==========================================================================
  // Per-pair refresh counters
  // ==========================================================================

  wire [NUM_PAIRS-1:0] pair_drained;
  wire [NUM_PAIRS-1:0] refpb_pair_ok;

  genvar pair;
  generate
    for (pair = 0; pair < NUM_PAIRS; pair = pair + 1) begin : g_pair
      localparam [PAIR_W-1:0] PAIR_ID = pair;
      wire in_pair = (slot_pair == PAIR_ID);
      wire far_faw = !in_pair && tm_refpb_faw_q;
      wire refpb_ready;
      reg [CNT_W-1:0] load;
      reg tm_refpb_q;

      always @(*) begin
        load = CNT_ZERO;
        if (slot_pre && in_pair) load = ld_trppb;
        if (slot_prea) load = ld_trpab;
        if (slot_rda && in_pair) load = ld_trdaact;
        if (slot_wra && in_pair) load = ld_twraact;
        if (slot_refpb) load = in_pair ? ld_tpbr2pbr : ld_far_refpb;
        if (slot_act && far_faw) load = ld_trrd;
      end

      mdc_timing_cnt #(
          .CNT_W(CNT_W)
      ) u_refpb_cnt (
          .clk       (clk),
          .rst_n     (rst_n),
          .load_value(load),
          .ready     (refpb_ready),
          .drained   (pair_drained[pair])
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tm_refpb_q <= 1'b1;
        end else begin
          tm_refpb_q <= base_ready && refpb_ready;
        end
      end

      wire pair_mask = (slot_pre && in_pair && tm_long[TM_TRPPB]) ||
                       (slot_prea && tm_long[TM_TRPAB]) ||
                       (slot_rda && in_pair && tm_long[TM_TRDAACT]) ||
                       (slot_wra && in_pair && tm_long[TM_TWRAACT]) ||
                       (slot_refpb && tm_long[TM_TPBR2PBR]) ||
                       ((slot_refpb || slot_act) && far_faw && tm_long[TM_TRRD]);

      assign refpb_pair_ok[pair] = tm_refpb_q && (!tm_refpb_faw_q || faw_ok) &&
                                   !base_mask && !pair_mask;
    end
  endgenerate

  // ==========================================================================
  // Banks
  // ==========================================================================

  wire [MDC_NUM_BANKS-1:0] pre_ready;
  wire [MDC_NUM_BANKS-1:0] bank_drained;

  genvar bank;
  generate
    for (bank = 0; bank < MDC_NUM_BANKS; bank = bank + 1) begin : g_bank
      localparam [MDC_BANK_W-1:0] BANK_ID = bank;
      localparam GROUP = bank / MDC_NUM_BGS;
      localparam PAIR = bank % NUM_PAIRS;

      mdc_timing_bank #(
          .CNT_W(CNT_W)
      ) u_bank (
          .clk           (clk),
          .rst_n         (rst_n),
          .tm_load       (tm_load),
          .tm_long       (tm_long),
          .slot_act      (slot_act),
          .slot_rd       (slot_rd),
          .slot_wr       (slot_wr),
          .slot_pre      (slot_pre),
          .slot_prea     (slot_prea),
          .slot_refpb    (slot_refpb),
          .slot_ap       (slot_ap),
          .same_bank     (slot_bank == BANK_ID),
          .in_pair       (slot_pair == BANK_ID[PAIR_W-1:0]),
          .base_ready    (base_ready),
          .rd_group_ready(rd_group_ready[GROUP]),
          .wr_group_ready(wr_group_ready[GROUP]),
          .base_mask     (base_mask),
          .rd_group_mask (rd_group_mask[GROUP]),
          .wr_group_mask (wr_group_mask[GROUP]),
          .faw_ok        (faw_ok),
          .tm_act_ok     (tm_act_ok[bank]),
          .tm_rd_ok      (tm_rd_ok[bank]),
          .tm_wr_ok      (tm_wr_ok[bank]),
          .tm_mwr_ok     (tm_mwr_ok[bank]),
          .tm_pre_ok     (tm_pre_ok[bank]),
          .pre_ready     (pre_ready[bank]),
          .bank_drained  (bank_drained[bank])
      );

      assign tm_refpb_ok[bank] = refpb_pair_ok[PAIR];
    end
  endgenerate

  // ==========================================================================
  // Channel registered terms
  // ==========================================================================

  reg tm_base_q;
  reg tm_prea_q;
  reg tm_refab_q;
  reg tm_mr_q;
  reg tm_pdx_q;
  reg tm_sre_q;
  reg tm_srx_q;
  reg tm_zql_q;
  reg tm_idle_q;

  wire idle_d = (&chan_drained) && faw_drained && (&rd_group_drained) &&
                (&wr_group_drained) && (&pair_drained) && (&bank_drained);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tm_base_q  <= 1'b1;
      tm_prea_q  <= 1'b1;
      tm_refab_q <= 1'b1;
      tm_mr_q    <= 1'b1;
      tm_pdx_q   <= 1'b1;
      tm_sre_q   <= 1'b1;
      tm_srx_q   <= 1'b1;
      tm_zql_q   <= 1'b1;
      tm_idle_q  <= 1'b1;
    end else begin
      tm_base_q  <= base_ready;
      tm_prea_q  <= base_ready && (&pre_ready);
      tm_refab_q <= base_ready && chan_ready[CH_REFAB];
      tm_mr_q    <= chan_ready[CH_ALL] && chan_ready[CH_MR];
      tm_pdx_q   <= base_ready && chan_ready[CH_PDX];
      tm_sre_q   <= base_ready && chan_ready[CH_SRE];
      tm_srx_q   <= base_ready && chan_ready[CH_SRX];
      tm_zql_q   <= base_ready && chan_ready[CH_ZQL];
      tm_idle_q  <= idle_d;
    end
  end

  // ==========================================================================
  // Channel command outputs
  // ==========================================================================

  wire prea_mask = (slot_act && tm_long[TM_TRAS]) ||
                   (slot_rd && tm_long[TM_TRTP]) ||
                   (slot_rda && tm_long[TM_TRDAACT]) ||
                   (slot_wr && tm_long[TM_TWTP]) ||
                   (slot_wra && tm_long[TM_TWRAACT]) ||
                   ((slot_pre || slot_prea) && tm_long[TM_TPPD]);
  wire close_mask = (slot_pre && tm_long[TM_TRPPB]) ||
                    (slot_prea && tm_long[TM_TRPAB]) ||
                    (slot_rda && tm_long[TM_TRDAACT]) ||
                    (slot_wra && tm_long[TM_TWRAACT]);
  wire refab_mask = close_mask || (slot_refpb && tm_long[TM_TRFCPB]);
  wire mr_mask = slot_mr && tm_long[TM_TMRW];

  // Power-down and self-refresh exits open their own state
  wire pdx_state = (slot_pde && !tm_long[TM_TCKE]) || (tm_pd_q && !slot_pdx && !slot_pde);
  wire srx_state = (slot_sre && !tm_long[TM_TSR]) || (tm_sr_q && !slot_srx && !slot_sre);

  assign tm_prea_ok  = tm_prea_q && !base_mask && !prea_mask;
  assign tm_refab_ok = tm_refab_q && !base_mask && !refab_mask;
  assign tm_mrw_ok   = tm_mr_q && !any_mask && !pd_mask && !sr_mask && !mr_mask;
  assign tm_mrr_ok   = tm_mrw_ok;
  assign tm_pde_ok   = tm_base_q && !base_mask;
  assign tm_pdx_ok   = tm_pdx_q && !any_mask && !mrd_mask && pdx_state && !sr_mask;
  assign tm_sre_ok   = tm_sre_q && !base_mask && !close_mask;
  assign tm_srx_ok   = tm_srx_q && !any_mask && !mrd_mask && srx_state && !pd_mask;
  assign tm_zqs_ok   = tm_pde_ok;
  assign tm_zql_ok   = tm_zql_q && !base_mask && !(slot_zqs && tm_long[TM_TZQCAL]);
  assign tm_idle     = tm_idle_q && !slot_valid;

endmodule
