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
  localparam LOAD_W = TM_NUM_LOADS * CNT_W;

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
      .clk           (clk),
      .rst_n         (rst_n),
      .tm_load       (tm_load),
      .tm_bank16_q   (tm_bank16_q),
      .tm_refpb_faw_q(tm_refpb_faw_q),
      .slot_cmd      (slot_cmd),
      .slot_bank_hot (slot_bank_hot),
      .slot_mrr      (slot_mrr),
      .chan_ready    (chan_ready),
      .rd_group_ready(rd_group_ready),
      .wr_group_ready(wr_group_ready),
      .refpb_ready   (refpb_ready),
      .tm_drained_q  (tm_chan_drained_q)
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
  // Banks
  // ==========================================================================

  wire [MDC_NUM_BANKS-1:0] pre_ready;
  wire [MDC_NUM_BGS-1:0] slot_mrr_group;
  wire [MDC_NUM_BANKS-1:0] tm_bank_drained_q;

  // MRR in the slot, one copy per bank group
  genvar group;
  generate
    for (group = 0; group < MDC_NUM_BGS; group = group + 1) begin : g_group
      assign slot_mrr_group[group] = slot_cmd_group[group*SC_SLOT_NUM+SC_MR] && slot_op[1];
    end
  endgenerate

  genvar bank;
  generate
    for (bank = 0; bank < MDC_NUM_BANKS; bank = bank + 1) begin : g_bank
      localparam GROUP = bank / MDC_NUM_BGS;

      mdc_timing_bank #(
          .CNT_W(CNT_W),
          .BANK (bank)
      ) u_bank (
          .clk           (clk),
          .rst_n         (rst_n),
          .tm_load       (tm_load),
          .tm_long       (tm_long),
          .tm_bank16_q   (tm_bank16_q),
          .tm_refpb_faw_q(tm_refpb_faw_q),
          .tm_pd_q       (tm_pd_q),
          .tm_sr_q       (tm_sr_q),
          .tm_faw_push_q (tm_faw_push_q),
          .tm_faw_hold_q (tm_faw_hold_q),
          .slot_cmd      (slot_cmd_group[GROUP*SC_SLOT_NUM+:SC_SLOT_NUM]),
          .slot_bank_hot (slot_bank_hot_group[GROUP*MDC_NUM_BANKS+:MDC_NUM_BANKS]),
          .slot_mrr      (slot_mrr_group[GROUP]),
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
