// ============================================================================
// mdc_timing.v : bank timing engine
// ============================================================================

module mdc_timing #(
    parameter CNT_W = 12,
    parameter SET_W = 512
) (
    input wire clk,
    input wire rst_n,

    // Timing set and configuration
    // The swap pulse is only checked in the bound checker, because the
    // switch sequence keeps the slot empty while the derived set takes up
    // the new set.
    input wire [SET_W-1:0] tset_active,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire             tset_swap,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire             cfg_bank16,
    input wire             cfg_refpb_faw,

    // Slot broadcast
    // The encoded fields are read by the bound checker only, except bit 1 of
    // the opcode, which tells MRR from MRW. The engine takes the one-hot
    // classes and bank that the scheduler registers beside them.
    input wire        slot_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [ 4:0] slot_op,
    input wire [ 3:0] slot_bank,
    input wire        slot_ap,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [15:0] slot_cmd,
    input wire [15:0] slot_bank_hot,

    // Copies of the one-hot fields, one per bank group for its bank units
    input wire [63:0] slot_cmd_group,
    input wire [63:0] slot_bank_hot_group,

    // Legality for the next cycle
    output wire [15:0] tm_act_ok,
    output wire [15:0] tm_rd_ok,
    output wire [15:0] tm_wr_ok,
    output wire [15:0] tm_mwr_ok,
    output wire [15:0] tm_pre_ok,
    output wire [15:0] tm_refpb_ok,
    output wire        tm_prea_ok,
    output wire        tm_refab_ok,
    output wire        tm_mrw_ok,
    output wire        tm_mrr_ok,
    output wire        tm_pde_ok,
    output wire        tm_pdx_ok,
    output wire        tm_sre_ok,
    output wire        tm_srx_ok,
    output wire        tm_zqs_ok,
    output wire        tm_zql_ok,
    output wire        tm_idle
);

  `include "mdc_defs.vh"
  `include "mdc_timing.vh"

  localparam NUM_PAIRS = MDC_NUM_BANKS / 2;
  localparam BANKS_PER_GROUP = MDC_NUM_BANKS / MDC_NUM_BGS;
  localparam LOAD_W = TM_NUM_LOADS * CNT_W;
  localparam GROUP_LOAD_W = TG_LD_NUM * CNT_W;
  localparam [CNT_W-1:0] CNT_ZERO = {CNT_W{1'b0}};

  // ==========================================================================
  // Derived set
  // ==========================================================================

  wire [      LOAD_W-1:0] tm_load;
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

  // ==========================================================================
  // Slot decode and shared masks
  // ==========================================================================

  reg tm_pd_q;
  reg tm_sr_q;
  wire [SC_NUM-1:0] slot_class;
  wire any_mask;
  wire mrd_mask;
  wire pd_mask;
  wire sr_mask;
  wire base_mask;

  wire slot_mrr = slot_class[SC_MR] && slot_op[1];

  mdc_timing_slot u_slot (
      .slot_cmd      (slot_cmd),
      .tm_refpb_faw_q(tm_refpb_faw_q),
      .slot_class    (slot_class)
  );

  mdc_timing_mask u_mask (
      .slot_class(slot_class),
      .tm_long   (tm_long),
      .tm_pd_q   (tm_pd_q),
      .tm_sr_q   (tm_sr_q),
      .any_mask  (any_mask),
      .mrd_mask  (mrd_mask),
      .pd_mask   (pd_mask),
      .sr_mask   (sr_mask),
      .base_mask (base_mask)
  );

  // ==========================================================================
  // Power-down and self-refresh state
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tm_pd_q <= 1'b0;
      tm_sr_q <= 1'b0;
    end else begin
      tm_pd_q <= pd_mask;
      tm_sr_q <= sr_mask;
    end
  end

  // ==========================================================================
  // Channel, bank-group and bank-pair counters
  // ==========================================================================

  wire [TM_NUM_CHAN-1:0] chan_ready;
  wire [MDC_NUM_BGS-1:0] rd_group_ready;
  wire [MDC_NUM_BGS-1:0] wr_group_ready;
  wire [NUM_PAIRS-1:0] refpb_ready;
  wire tm_chan_drained_q;

  mdc_timing_chan #(
      .CNT_W(CNT_W)
  ) u_chan (
      .clk                (clk),
      .rst_n              (rst_n),
      .tm_load            (tm_load),
      .tm_bank16_q        (tm_bank16_q),
      .tm_refpb_faw_q     (tm_refpb_faw_q),
      .slot_cmd           (slot_cmd),
      .slot_bank_hot      (slot_bank_hot),
      .slot_mrr           (slot_mrr),
      .slot_cmd_group     (slot_cmd_group),
      .slot_bank_hot_group(slot_bank_hot_group),
      .chan_ready         (chan_ready),
      .rd_group_ready     (rd_group_ready),
      .wr_group_ready     (wr_group_ready),
      .refpb_ready        (refpb_ready),
      .tm_drained_q       (tm_chan_drained_q)
  );

  wire base_ready = chan_ready[TM_CH_ALL] && chan_ready[TM_CH_NONMR];
  wire [MDC_NUM_BGS-1:0] rd_ready = rd_group_ready & {MDC_NUM_BGS{chan_ready[TM_CH_READ]}};

  // ==========================================================================
  // Four-activate window
  // ==========================================================================

  wire tm_faw_push_q;
  wire tm_faw_hold_q;
  wire tm_faw_drained_q;

  mdc_timing_faw #(
      .CNT_W(CNT_W)
  ) u_faw (
      .clk          (clk),
      .rst_n        (rst_n),
      .tfaw_load    (tm_load[TM_TFAW*CNT_W+:CNT_W]),
      .slot_push    (slot_class[SC_PUSH]),
      .tm_faw_push_q(tm_faw_push_q),
      .tm_faw_hold_q(tm_faw_hold_q),
      .tm_drained_q (tm_faw_drained_q)
  );

  wire faw_ok = slot_class[SC_PUSH] ? tm_faw_push_q : tm_faw_hold_q;

  // ==========================================================================
  // Bank-group slot terms
  // ==========================================================================

  wire [CNT_W-1:0] ld_trcd = tm_load[TM_TRCD*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_tras = tm_load[TM_TRAS*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_trc = tm_load[TM_TRC*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_trppb = tm_load[TM_TRPPB*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_trpab = tm_load[TM_TRPAB*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_trrd = tm_load[TM_TRRD*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_tppd = tm_load[TM_TPPD*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_tccdmw = tm_load[TM_TCCDMW*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_trtp = tm_load[TM_TRTP*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_twtp = tm_load[TM_TWTP*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_rda_pre = tm_load[TM_RDA_PRE*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_wra_pre = tm_load[TM_WRA_PRE*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_trdaact = tm_load[TM_TRDAACT*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_twraact = tm_load[TM_TWRAACT*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_trfcpb = tm_load[TM_TRFCPB*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ld_far_act = tm_load[TM_FAR_ACT*CNT_W+:CNT_W];

  wire [MDC_NUM_BGS*TG_NUM-1:0] group_term;
  wire [MDC_NUM_BGS*GROUP_LOAD_W-1:0] group_load;

  // Each group decodes its own slot copy once for its four banks, so that a
  // class bit of the copy reaches the outputs through one set of masks and
  // not through the decode and counter loads of every bank.
  genvar group;
  generate
    for (group = 0; group < MDC_NUM_BGS; group = group + 1) begin : g_group
      localparam GROUP_LOW = group * MDC_NUM_BANKS + group * BANKS_PER_GROUP;
      wire [SC_NUM-1:0] group_class;
      wire group_base_mask;

      // Only the combined mask is read per group
      /* verilator lint_off UNUSEDSIGNAL */
      wire group_any_mask;
      wire group_mrd_mask;
      wire group_pd_mask;
      wire group_sr_mask;
      /* verilator lint_on UNUSEDSIGNAL */

      mdc_timing_slot u_slot (
          .slot_cmd      (slot_cmd_group[group*SC_SLOT_NUM+:SC_SLOT_NUM]),
          .tm_refpb_faw_q(tm_refpb_faw_q),
          .slot_class    (group_class)
      );

      mdc_timing_mask u_mask (
          .slot_class(group_class),
          .tm_long   (tm_long),
          .tm_pd_q   (tm_pd_q),
          .tm_sr_q   (tm_sr_q),
          .any_mask  (group_any_mask),
          .mrd_mask  (group_mrd_mask),
          .pd_mask   (group_pd_mask),
          .sr_mask   (group_sr_mask),
          .base_mask (group_base_mask)
      );

      wire is_act = group_class[SC_ACT];
      wire is_rd = group_class[SC_RD];
      wire is_wr = group_class[SC_WR];
      wire is_pre = group_class[SC_PRE];
      wire is_prea = group_class[SC_PREA];
      wire is_refpb = group_class[SC_REFPB];
      wire is_rda = group_class[SC_RDA];
      wire is_wra = group_class[SC_WRA];
      wire is_mrr = group_class[SC_MR] && slot_op[1];
      wire same_group = !tm_bank16_q && (|slot_bank_hot_group[GROUP_LOW+:BANKS_PER_GROUP]);
      wire group_faw_ok = group_class[SC_PUSH] ? tm_faw_push_q : tm_faw_hold_q;

      // Masks by position of the slot bank
      wire act_any_mask = is_prea && tm_long[TM_TRPAB];
      wire act_same_mask = (is_act && tm_long[TM_TRC]) ||
                           (is_pre && tm_long[TM_TRPPB]) ||
                           (is_rda && tm_long[TM_TRDAACT]) ||
                           (is_wra && tm_long[TM_TWRAACT]);
      wire act_other_mask = is_act && tm_long[TM_TRRD];
      wire act_pair_mask = is_refpb && tm_long[TM_TRFCPB];
      wire act_far_mask = is_refpb && tm_long[TM_FAR_ACT];
      wire col_same_mask = is_act && tm_long[TM_TRCD];
      wire rd_group_mask = is_wr && (same_group ? tm_long[TM_TWTRL] : tm_long[TM_TWTRS]);
      wire wr_group_mask = (is_wr && (same_group ? tm_long[TM_TCCDL] : tm_long[TM_TCCDS])) ||
                           (is_rd && tm_long[TM_TRTW]);
      wire mwr_same_mask = col_same_mask || (is_wr && tm_long[TM_TCCDMW]);
      wire pre_any_mask = (is_pre || is_prea) && tm_long[TM_TPPD];
      wire pre_same_mask = (is_act && tm_long[TM_TRAS]) ||
                           (is_rd && tm_long[TM_TRTP]) ||
                           (is_rda && tm_long[TM_TRDAACT]) ||
                           (is_wr && tm_long[TM_TWTP]) ||
                           (is_wra && tm_long[TM_TWRAACT]);

      // The read spacing is two cycles or more, so an RD or MRR in the slot
      // always holds the next RD, and tCCD needs no term of its own here
      wire read_mask = is_rd || is_mrr;

      wire [TG_NUM-1:0] term;

      assign term[TG_ACT_OK]                  = group_faw_ok && !group_base_mask && !act_any_mask;
      assign term[TG_ACT_SAME]                = act_same_mask;
      assign term[TG_ACT_OTHER]               = act_other_mask;
      assign term[TG_ACT_PAIR]                = act_pair_mask;
      assign term[TG_ACT_FAR]                 = act_far_mask;
      assign term[TG_RD_OK]                   = !group_base_mask && !rd_group_mask && !read_mask;
      assign term[TG_WR_OK]                   = !group_base_mask && !wr_group_mask;
      assign term[TG_COL_SAME]                = col_same_mask;
      assign term[TG_MWR_SAME]                = mwr_same_mask;
      assign term[TG_PRE_OK]                  = !group_base_mask && !pre_any_mask;
      assign term[TG_PRE_SAME]                = pre_same_mask;

      assign group_term[group*TG_NUM+:TG_NUM] = term;

      // Counter loads
      reg  [CNT_W-1:0] act_same_load;
      reg  [CNT_W-1:0] act_other_load;
      reg  [CNT_W-1:0] pre_same_load;
      wire [CNT_W-1:0] act_pair_load = is_refpb ? ld_trfcpb : act_other_load;
      wire [CNT_W-1:0] act_far_load = is_refpb ? ld_far_act : act_other_load;
      wire [CNT_W-1:0] pre_other_load = (is_pre || is_prea) ? ld_tppd : CNT_ZERO;
      wire [CNT_W-1:0] col_same_load = is_act ? ld_trcd : CNT_ZERO;
      wire [CNT_W-1:0] mwr_same_load = is_wr ? ld_tccdmw : CNT_ZERO;

      always @(*) begin
        act_same_load = CNT_ZERO;
        if (is_act) act_same_load = ld_trc;
        if (is_pre) act_same_load = ld_trppb;
        if (is_prea) act_same_load = ld_trpab;
        if (is_rda) act_same_load = ld_trdaact;
        if (is_wra) act_same_load = ld_twraact;
        if (is_refpb) act_same_load = ld_trfcpb;
      end

      always @(*) begin
        act_other_load = CNT_ZERO;
        if (is_act) act_other_load = ld_trrd;
        if (is_prea) act_other_load = ld_trpab;
      end

      always @(*) begin
        pre_same_load = CNT_ZERO;
        if (is_act) pre_same_load = ld_tras;
        if (is_rd) pre_same_load = is_rda ? ld_rda_pre : ld_trtp;
        if (is_wr) pre_same_load = is_wra ? ld_wra_pre : ld_twtp;
        if (is_pre || is_prea) pre_same_load = ld_tppd;
      end

      wire [GROUP_LOAD_W-1:0] load;

      assign load[TG_LD_ACT_SAME*CNT_W+:CNT_W] = act_same_load;
      assign load[TG_LD_ACT_PAIR*CNT_W+:CNT_W] = act_pair_load;
      assign load[TG_LD_ACT_FAR*CNT_W+:CNT_W] = act_far_load;
      assign load[TG_LD_PRE_SAME*CNT_W+:CNT_W] = pre_same_load;
      assign load[TG_LD_PRE_OTHER*CNT_W+:CNT_W] = pre_other_load;
      assign load[TG_LD_COL_SAME*CNT_W+:CNT_W] = col_same_load;
      assign load[TG_LD_MWR_SAME*CNT_W+:CNT_W] = mwr_same_load;

      assign group_load[group*GROUP_LOAD_W+:GROUP_LOAD_W] = load;
    end
  endgenerate

  // ==========================================================================
  // Banks
  // ==========================================================================

  wire [MDC_NUM_BANKS-1:0] pre_ready;
  wire [MDC_NUM_BANKS-1:0] tm_bank_drained_q;

  genvar bank;
  generate
    for (bank = 0; bank < MDC_NUM_BANKS; bank = bank + 1) begin : g_bank
      localparam GROUP = bank / BANKS_PER_GROUP;

      mdc_timing_bank #(
          .CNT_W(CNT_W),
          .BANK (bank)
      ) u_bank (
          .clk           (clk),
          .rst_n         (rst_n),
          .slot_bank_hot (slot_bank_hot_group[GROUP*MDC_NUM_BANKS+:MDC_NUM_BANKS]),
          .group_term    (group_term[GROUP*TG_NUM+:TG_NUM]),
          .group_load    (group_load[GROUP*GROUP_LOAD_W+:GROUP_LOAD_W]),
          .base_ready    (base_ready),
          .rd_group_ready(rd_ready[GROUP]),
          .wr_group_ready(wr_group_ready[GROUP]),
          .tm_act_ok     (tm_act_ok[bank]),
          .tm_rd_ok      (tm_rd_ok[bank]),
          .tm_wr_ok      (tm_wr_ok[bank]),
          .tm_mwr_ok     (tm_mwr_ok[bank]),
          .tm_pre_ok     (tm_pre_ok[bank]),
          .pre_ready     (pre_ready[bank]),
          .tm_drained_q  (tm_bank_drained_q[bank])
      );
    end
  endgenerate

  // ==========================================================================
  // Bank-pair refresh outputs
  // ==========================================================================

  wire [NUM_PAIRS-1:0] refpb_pair_ok;

  genvar pair;
  generate
    for (pair = 0; pair < NUM_PAIRS; pair = pair + 1) begin : g_pair
      wire in_pair = slot_bank_hot[pair] || slot_bank_hot[pair+NUM_PAIRS];
      wire far_faw = !in_pair && tm_refpb_faw_q;
      reg  tm_refpb_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tm_refpb_q <= 1'b1;
        end else begin
          tm_refpb_q <= base_ready && refpb_ready[pair];
        end
      end

      wire pair_mask = (slot_class[SC_PRE] && in_pair && tm_long[TM_TRPPB]) ||
                       (slot_class[SC_PREA] && tm_long[TM_TRPAB]) ||
                       (slot_class[SC_RDA] && in_pair && tm_long[TM_TRDAACT]) ||
                       (slot_class[SC_WRA] && in_pair && tm_long[TM_TWRAACT]) ||
                       (slot_class[SC_REFPB] && tm_long[TM_TPBR2PBR]) ||
                       ((slot_class[SC_REFPB] || slot_class[SC_ACT]) && far_faw && tm_long[TM_TRRD]);

      assign refpb_pair_ok[pair] = tm_refpb_q && (!tm_refpb_faw_q || faw_ok) &&
                                   !base_mask && !pair_mask;
    end

    for (bank = 0; bank < MDC_NUM_BANKS; bank = bank + 1) begin : g_refpb
      assign tm_refpb_ok[bank] = refpb_pair_ok[bank%NUM_PAIRS];
    end
  endgenerate

  // ==========================================================================
  // Channel registered terms
  // ==========================================================================

  reg tm_base_q;
  reg tm_prea_q;
  reg tm_refab_q;
  reg tm_mrw_q;
  reg tm_mrr_q;
  reg tm_pdx_q;
  reg tm_sre_q;
  reg tm_srx_q;
  reg tm_zql_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tm_base_q  <= 1'b1;
      tm_prea_q  <= 1'b1;
      tm_refab_q <= 1'b1;
      tm_mrw_q   <= 1'b1;
      tm_mrr_q   <= 1'b1;
      tm_pdx_q   <= 1'b1;
      tm_sre_q   <= 1'b1;
      tm_srx_q   <= 1'b1;
      tm_zql_q   <= 1'b1;
    end else begin
      tm_base_q  <= base_ready;
      tm_prea_q  <= base_ready && (&pre_ready);
      tm_refab_q <= base_ready && chan_ready[TM_CH_REFAB];
      tm_mrw_q   <= chan_ready[TM_CH_ALL] && chan_ready[TM_CH_MR] && chan_ready[TM_CH_MRW];
      tm_mrr_q   <= chan_ready[TM_CH_ALL] && chan_ready[TM_CH_MR] && chan_ready[TM_CH_READ];
      tm_pdx_q   <= base_ready && chan_ready[TM_CH_PDX];
      tm_sre_q   <= base_ready && chan_ready[TM_CH_SRE];
      tm_srx_q   <= base_ready && chan_ready[TM_CH_SRX];
      tm_zql_q   <= base_ready && chan_ready[TM_CH_ZQL];
    end
  end

  // ==========================================================================
  // Channel command outputs
  // ==========================================================================

  wire prea_mask = (slot_class[SC_ACT] && tm_long[TM_TRAS]) ||
                   (slot_class[SC_RD] && tm_long[TM_TRTP]) ||
                   (slot_class[SC_RDA] && tm_long[TM_TRDAACT]) ||
                   (slot_class[SC_WR] && tm_long[TM_TWTP]) ||
                   (slot_class[SC_WRA] && tm_long[TM_TWRAACT]) ||
                   ((slot_class[SC_PRE] || slot_class[SC_PREA]) && tm_long[TM_TPPD]);
  wire close_mask = (slot_class[SC_PRE] && tm_long[TM_TRPPB]) ||
                    (slot_class[SC_PREA] && tm_long[TM_TRPAB]) ||
                    (slot_class[SC_RDA] && tm_long[TM_TRDAACT]) ||
                    (slot_class[SC_WRA] && tm_long[TM_TWRAACT]);
  wire refab_mask = close_mask || (slot_class[SC_REFPB] && tm_long[TM_TRFCPB]);
  wire mr_mask = slot_class[SC_MR] && tm_long[TM_TMRW];
  wire mrw_mask = (slot_class[SC_PRE] && tm_long[TM_TRPPB]) ||
                  (slot_class[SC_PREA] && tm_long[TM_TRPAB]);
  wire read_mask = slot_class[SC_RD] || slot_mrr;

  // Power-down and self-refresh exits open their own state
  wire pdx_state = (slot_class[SC_PDE] && !tm_long[TM_TCKE]) || (tm_pd_q && !slot_class[SC_PDX] && !slot_class[SC_PDE]);
  wire srx_state = (slot_class[SC_SRE] && !tm_long[TM_TSR]) || (tm_sr_q && !slot_class[SC_SRX] && !slot_class[SC_SRE]);

  assign tm_prea_ok = tm_prea_q && !base_mask && !prea_mask;
  assign tm_refab_ok = tm_refab_q && !base_mask && !refab_mask;
  assign tm_mrw_ok = tm_mrw_q && !any_mask && !pd_mask && !sr_mask && !mr_mask && !mrw_mask;
  assign tm_mrr_ok = tm_mrr_q && !any_mask && !pd_mask && !sr_mask && !mr_mask && !read_mask;
  assign tm_pde_ok = tm_base_q && !base_mask;
  assign tm_pdx_ok = tm_pdx_q && !any_mask && !mrd_mask && pdx_state && !sr_mask;
  assign tm_sre_ok = tm_sre_q && !base_mask && !close_mask;
  assign tm_srx_ok = tm_srx_q && !any_mask && !mrd_mask && srx_state && !pd_mask;
  assign tm_zqs_ok = tm_pde_ok;
  assign tm_zql_ok = tm_zql_q && !base_mask && !(slot_class[SC_ZQS] && tm_long[TM_TZQCAL]);

  // Every counter has expired and nothing is in the slot
  assign tm_idle = tm_chan_drained_q && tm_faw_drained_q && (&tm_bank_drained_q) && !slot_valid;

endmodule
