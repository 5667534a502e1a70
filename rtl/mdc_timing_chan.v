// ============================================================================
// mdc_timing_chan.v : channel, bank-group and bank-pair counters
// ============================================================================

module mdc_timing_chan #(
    parameter CNT_W = 12
) (
    clk,
    rst_n,
    tm_load,
    tm_bank16_q,
    tm_refpb_faw_q,
    slot_cmd,
    slot_bank_hot,
    slot_mrr,
    slot_cmd_group,
    slot_bank_hot_group,
    chan_ready,
    rd_group_ready,
    wr_group_ready,
    refpb_ready,
    tm_drained_q
);

  `include "mdc_defs.vh"
  `include "mdc_timing.vh"

  localparam NUM_PAIRS = MDC_NUM_BANKS / 2;
  localparam BANKS_PER_GROUP = MDC_NUM_BANKS / MDC_NUM_BGS;
  localparam LOAD_W = TM_NUM_LOADS * CNT_W;
  localparam NUM_CHAN_CNT = TM_NUM_CHAN;
  localparam [CNT_W-1:0] CNT_ZERO = {CNT_W{1'b0}};

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;

  // Only the channel entries of the table are read here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LOAD_W-1:0] tm_load;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire tm_bank16_q;
  input wire tm_refpb_faw_q;

  input wire [SC_SLOT_NUM-1:0] slot_cmd;
  input wire [MDC_NUM_BANKS-1:0] slot_bank_hot;
  input wire slot_mrr;

  // Copies of the one-hot fields, one per bank group for its counters
  input wire [MDC_NUM_BGS*SC_SLOT_NUM-1:0] slot_cmd_group;
  input wire [MDC_NUM_BGS*MDC_NUM_BANKS-1:0] slot_bank_hot_group;

  // Lookahead flags, indexed by the TM_CH_* counters
  output wire [NUM_CHAN_CNT-1:0] chan_ready;
  output wire [MDC_NUM_BGS-1:0] rd_group_ready;
  output wire [MDC_NUM_BGS-1:0] wr_group_ready;
  output wire [NUM_PAIRS-1:0] refpb_ready;
  output reg tm_drained_q;

  // ==========================================================================
  // Table entries and slot decode
  // ==========================================================================

  wire [ CNT_W-1:0] ld_trppb = tm_load[TM_TRPPB*CNT_W+:CNT_W];
  wire [ CNT_W-1:0] ld_trpab = tm_load[TM_TRPAB*CNT_W+:CNT_W];
  wire [ CNT_W-1:0] ld_trrd = tm_load[TM_TRRD*CNT_W+:CNT_W];
  wire [ CNT_W-1:0] ld_tccdl = tm_load[TM_TCCDL*CNT_W+:CNT_W];
  wire [ CNT_W-1:0] ld_tccds = tm_load[TM_TCCDS*CNT_W+:CNT_W];
  wire [ CNT_W-1:0] ld_trtw = tm_load[TM_TRTW*CNT_W+:CNT_W];
  wire [ CNT_W-1:0] ld_twtrl = tm_load[TM_TWTRL*CNT_W+:CNT_W];
  wire [ CNT_W-1:0] ld_twtrs = tm_load[TM_TWTRS*CNT_W+:CNT_W];
  wire [ CNT_W-1:0] ld_trdaact = tm_load[TM_TRDAACT*CNT_W+:CNT_W];
  wire [ CNT_W-1:0] ld_twraact = tm_load[TM_TWRAACT*CNT_W+:CNT_W];
  wire [ CNT_W-1:0] ld_tmrw = tm_load[TM_TMRW*CNT_W+:CNT_W];
  wire [ CNT_W-1:0] ld_tmrd = tm_load[TM_TMRD*CNT_W+:CNT_W];
  wire [ CNT_W-1:0] ld_trfcpb = tm_load[TM_TRFCPB*CNT_W+:CNT_W];
  wire [ CNT_W-1:0] ld_tpbr2pbr = tm_load[TM_TPBR2PBR*CNT_W+:CNT_W];
  wire [ CNT_W-1:0] ld_far_refpb = tm_load[TM_FAR_REFPB*CNT_W+:CNT_W];
  wire [ CNT_W-1:0] ld_tcke = tm_load[TM_TCKE*CNT_W+:CNT_W];
  wire [ CNT_W-1:0] ld_tsr = tm_load[TM_TSR*CNT_W+:CNT_W];
  wire [ CNT_W-1:0] ld_tzqcal = tm_load[TM_TZQCAL*CNT_W+:CNT_W];
  wire [ CNT_W-1:0] ld_caact = tm_load[TM_CAACT*CNT_W+:CNT_W];
  wire [ CNT_W-1:0] ld_cacol = tm_load[TM_CACOL*CNT_W+:CNT_W];
  wire [ CNT_W-1:0] ld_capre = tm_load[TM_CAPRE*CNT_W+:CNT_W];
  wire [ CNT_W-1:0] ld_caref = tm_load[TM_CAREF*CNT_W+:CNT_W];
  wire [ CNT_W-1:0] ld_camr = tm_load[TM_CAMR*CNT_W+:CNT_W];
  wire [ CNT_W-1:0] ld_caoth = tm_load[TM_CAOTH*CNT_W+:CNT_W];
  wire [ CNT_W-1:0] ld_refab_all = tm_load[TM_REFAB_ALL*CNT_W+:CNT_W];
  wire [ CNT_W-1:0] ld_pdx_all = tm_load[TM_PDX_ALL*CNT_W+:CNT_W];
  wire [ CNT_W-1:0] ld_srx_all = tm_load[TM_SRX_ALL*CNT_W+:CNT_W];
  wire [ CNT_W-1:0] ld_zql_all = tm_load[TM_ZQL_ALL*CNT_W+:CNT_W];
  wire [ CNT_W-1:0] ld_rd_gap = tm_load[TM_RD_GAP*CNT_W+:CNT_W];

  // The push class is not used here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SC_NUM-1:0] slot_class;
  /* verilator lint_on UNUSEDSIGNAL */

  mdc_timing_slot u_slot (
      .slot_cmd      (slot_cmd),
      .tm_refpb_faw_q(tm_refpb_faw_q),
      .slot_class    (slot_class)
  );

  // ==========================================================================
  // Channel counters
  // ==========================================================================

  reg  [CNT_W-1:0] all_load;
  wire [CNT_W-1:0] nonmr_load = slot_class[SC_MR] ? ld_tmrd : CNT_ZERO;
  wire [CNT_W-1:0] mr_load = slot_class[SC_MR] ? ld_tmrw : CNT_ZERO;
  reg  [CNT_W-1:0] refab_load;
  reg  [CNT_W-1:0] sre_load;
  wire [CNT_W-1:0] pdx_load = slot_class[SC_PDE] ? ld_tcke : CNT_ZERO;
  wire [CNT_W-1:0] srx_load = slot_class[SC_SRE] ? ld_tsr : CNT_ZERO;
  wire [CNT_W-1:0] zql_load = slot_class[SC_ZQS] ? ld_tzqcal : CNT_ZERO;
  reg  [CNT_W-1:0] mrw_load;
  wire [CNT_W-1:0] read_load = (slot_class[SC_RD] || slot_mrr) ? ld_rd_gap : CNT_ZERO;

  // Command bus occupancy and any-command spacings
  always @(*) begin
    all_load = CNT_ZERO;
    if (slot_class[SC_ACT]) all_load = ld_caact;
    if (slot_class[SC_RD] || slot_class[SC_WR]) all_load = ld_cacol;
    if (slot_class[SC_PRE] || slot_class[SC_PREA]) all_load = ld_capre;
    if (slot_class[SC_REFAB]) all_load = ld_refab_all;
    if (slot_class[SC_REFPB]) all_load = ld_caref;
    if (slot_class[SC_MR]) all_load = ld_camr;
    if (slot_class[SC_PDE] || slot_class[SC_SRE] || slot_class[SC_ZQS]) all_load = ld_caoth;
    if (slot_class[SC_PDX]) all_load = ld_pdx_all;
    if (slot_class[SC_SRX]) all_load = ld_srx_all;
    if (slot_class[SC_ZQL]) all_load = ld_zql_all;
  end

  always @(*) begin
    refab_load = CNT_ZERO;
    if (slot_class[SC_PRE]) refab_load = ld_trppb;
    if (slot_class[SC_PREA]) refab_load = ld_trpab;
    if (slot_class[SC_RDA]) refab_load = ld_trdaact;
    if (slot_class[SC_WRA]) refab_load = ld_twraact;
    if (slot_class[SC_REFPB]) refab_load = ld_trfcpb;
  end

  always @(*) begin
    sre_load = CNT_ZERO;
    if (slot_class[SC_PRE]) sre_load = ld_trppb;
    if (slot_class[SC_PREA]) sre_load = ld_trpab;
    if (slot_class[SC_RDA]) sre_load = ld_trdaact;
    if (slot_class[SC_WRA]) sre_load = ld_twraact;
  end

  // Precharge to mode-register write
  always @(*) begin
    mrw_load = CNT_ZERO;
    if (slot_class[SC_PRE]) mrw_load = ld_trppb;
    if (slot_class[SC_PREA]) mrw_load = ld_trpab;
  end

  wire [NUM_CHAN_CNT*CNT_W-1:0] chan_load;
  wire [NUM_CHAN_CNT-1:0] chan_drained;

  assign chan_load[TM_CH_ALL*CNT_W+:CNT_W]   = all_load;
  assign chan_load[TM_CH_NONMR*CNT_W+:CNT_W] = nonmr_load;
  assign chan_load[TM_CH_MR*CNT_W+:CNT_W]    = mr_load;
  assign chan_load[TM_CH_REFAB*CNT_W+:CNT_W] = refab_load;
  assign chan_load[TM_CH_SRE*CNT_W+:CNT_W]   = sre_load;
  assign chan_load[TM_CH_PDX*CNT_W+:CNT_W]   = pdx_load;
  assign chan_load[TM_CH_SRX*CNT_W+:CNT_W]   = srx_load;
  assign chan_load[TM_CH_ZQL*CNT_W+:CNT_W]   = zql_load;
  assign chan_load[TM_CH_MRW*CNT_W+:CNT_W]   = mrw_load;
  assign chan_load[TM_CH_READ*CNT_W+:CNT_W]  = read_load;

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

  // ==========================================================================
  // Bank-group counters
  // ==========================================================================

  wire [MDC_NUM_BGS-1:0] rd_group_drained;
  wire [MDC_NUM_BGS-1:0] wr_group_drained;

  genvar group;
  generate
    for (group = 0; group < MDC_NUM_BGS; group = group + 1) begin : g_group
      // Only the group's own banks and its column classes are read here
      /* verilator lint_off UNUSEDSIGNAL */
      wire [MDC_NUM_BANKS-1:0] group_bank_hot = slot_bank_hot_group[group*MDC_NUM_BANKS+:MDC_NUM_BANKS];
      wire [SC_SLOT_NUM-1:0] group_cmd = slot_cmd_group[group*SC_SLOT_NUM+:SC_SLOT_NUM];
      /* verilator lint_on UNUSEDSIGNAL */
      wire same_group = !tm_bank16_q && (|group_bank_hot[group*BANKS_PER_GROUP+:BANKS_PER_GROUP]);
      reg [CNT_W-1:0] rd_load;
      reg [CNT_W-1:0] wr_load;

      always @(*) begin
        rd_load = CNT_ZERO;
        wr_load = CNT_ZERO;
        if (group_cmd[SC_RD]) begin
          rd_load = same_group ? ld_tccdl : ld_tccds;
          wr_load = ld_trtw;
        end
        if (group_cmd[SC_WR]) begin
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
    end
  endgenerate

  // ==========================================================================
  // Per-pair refresh counters
  // ==========================================================================

  wire [NUM_PAIRS-1:0] pair_drained;

  genvar pair;
  generate
    for (pair = 0; pair < NUM_PAIRS; pair = pair + 1) begin : g_pair
      wire in_pair = slot_bank_hot[pair] || slot_bank_hot[pair+NUM_PAIRS];
      wire far_faw = !in_pair && tm_refpb_faw_q;
      reg [CNT_W-1:0] load;

      always @(*) begin
        load = CNT_ZERO;
        if (slot_class[SC_PRE] && in_pair) load = ld_trppb;
        if (slot_class[SC_PREA]) load = ld_trpab;
        if (slot_class[SC_RDA] && in_pair) load = ld_trdaact;
        if (slot_class[SC_WRA] && in_pair) load = ld_twraact;
        if (slot_class[SC_REFPB]) load = in_pair ? ld_tpbr2pbr : ld_far_refpb;
        if (slot_class[SC_ACT] && far_faw) load = ld_trrd;
      end

      mdc_timing_cnt #(
          .CNT_W(CNT_W)
      ) u_refpb_cnt (
          .clk       (clk),
          .rst_n     (rst_n),
          .load_value(load),
          .ready     (refpb_ready[pair]),
          .drained   (pair_drained[pair])
      );
    end
  endgenerate

  // ==========================================================================
  // Expiry
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tm_drained_q <= 1'b1;
    end else begin
      tm_drained_q <= (&chan_drained) && (&rd_group_drained) && (&wr_group_drained) &&
                      (&pair_drained);
    end
  end

endmodule
