// ============================================================================
// mdc_regs_tset.v : timing-set shadow and commit store
// ============================================================================

// The port list is declared in the body so that the widths can use the
// localparams of the include files.
module mdc_regs_tset #(
    parameter NUM_CH = 2
) (
    clk,
    rst_n,
    apb_pwdata,
    regs_strb_mask,
    regs_wr_timing,
    regs_wr_mr,
    regs_wr_set,
    regs_wr_entry,
    regs_commit_now,
    regs_load_active,
    regs_load_fsp,
    regs_target_next,
    regs_mr_set,
    regs_rd_commit,
    regs_rd_set,
    regs_rd_word,
    regs_tset_rdata,
    tset_active,
    tset_swap,
    active_fsp,
    tset_target,
    seq_mr_idx,
    seq_mr_entry,
    seq_mr_count
);

  `include "mdc_defs.vh"
  `include "mdc_tset.vh"

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam WORD_W = 32;
  localparam NUM_SETS = MDC_NUM_FSP;
  localparam MR_ENTRY_W = TS_MR_ADDR_LSB + TS_MR_ADDR_W;
  localparam MR_W = TSET_MR_ENTRIES * MR_ENTRY_W;
  localparam WORD_IDX_W = $clog2(TSET_WORDS);
  localparam [TSET_W-1:0] TSET_RESET = {TSET_W{1'b0}};
  localparam [MR_W-1:0] MR_RESET = {MR_W{1'b0}};

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  input wire [WORD_W-1:0] apb_pwdata;
  input wire [WORD_W-1:0] regs_strb_mask;
  input wire regs_wr_timing;
  input wire regs_wr_mr;
  input wire [MDC_FSP_W-1:0] regs_wr_set;
  input wire [TSET_MR_IDX_W-1:0] regs_wr_entry;
  input wire [NUM_SETS-1:0] regs_commit_now;

  input wire regs_load_active;
  input wire [MDC_FSP_W-1:0] regs_load_fsp;
  input wire [MDC_FSP_W-1:0] regs_target_next;
  input wire [MDC_FSP_W-1:0] regs_mr_set;

  input wire regs_rd_commit;
  input wire [MDC_FSP_W-1:0] regs_rd_set;
  input wire [WORD_IDX_W-1:0] regs_rd_word;
  output reg [WORD_W-1:0] regs_tset_rdata;

  output reg [TSET_W-1:0] tset_active;
  output reg tset_swap;
  output reg [MDC_FSP_W-1:0] active_fsp;
  output reg [TSET_W-1:0] tset_target;

  input wire [NUM_CH*TSET_MR_IDX_W-1:0] seq_mr_idx;
  output wire [NUM_CH*MR_ENTRY_W-1:0] seq_mr_entry;
  output wire [TS_MRCNT_W-1:0] seq_mr_count;

  // --------------------------------------------------------------------------
  // Timing-set field mask
  // --------------------------------------------------------------------------
  // Bits outside the named fields of the timing-set layout are reserved, read
  // as zero and are not stored.
  function [TSET_W-1:0] tset_field_mask;
    input [TSET_W-1:0] reserved;
    begin
      tset_field_mask = reserved;
      tset_field_mask[TS_TRCD_LSB+:TS_TRCD_W] = {TS_TRCD_W{1'b1}};
      tset_field_mask[TS_TRAS_LSB+:TS_TRAS_W] = {TS_TRAS_W{1'b1}};
      tset_field_mask[TS_TRC_LSB+:TS_TRC_W] = {TS_TRC_W{1'b1}};
      tset_field_mask[TS_TRPPB_LSB+:TS_TRPPB_W] = {TS_TRPPB_W{1'b1}};
      tset_field_mask[TS_TRPAB_LSB+:TS_TRPAB_W] = {TS_TRPAB_W{1'b1}};
      tset_field_mask[TS_TRRD_LSB+:TS_TRRD_W] = {TS_TRRD_W{1'b1}};
      tset_field_mask[TS_TFAW_LSB+:TS_TFAW_W] = {TS_TFAW_W{1'b1}};
      tset_field_mask[TS_TPPD_LSB+:TS_TPPD_W] = {TS_TPPD_W{1'b1}};
      tset_field_mask[TS_TCCDL_LSB+:TS_TCCDL_W] = {TS_TCCDL_W{1'b1}};
      tset_field_mask[TS_TCCDS_LSB+:TS_TCCDS_W] = {TS_TCCDS_W{1'b1}};
      tset_field_mask[TS_TCCDMW_LSB+:TS_TCCDMW_W] = {TS_TCCDMW_W{1'b1}};
      tset_field_mask[TS_TRTW_LSB+:TS_TRTW_W] = {TS_TRTW_W{1'b1}};
      tset_field_mask[TS_TWTRL_LSB+:TS_TWTRL_W] = {TS_TWTRL_W{1'b1}};
      tset_field_mask[TS_TWTRS_LSB+:TS_TWTRS_W] = {TS_TWTRS_W{1'b1}};
      tset_field_mask[TS_TRTP_LSB+:TS_TRTP_W] = {TS_TRTP_W{1'b1}};
      tset_field_mask[TS_TWTP_LSB+:TS_TWTP_W] = {TS_TWTP_W{1'b1}};
      tset_field_mask[TS_TRDAACT_LSB+:TS_TRDAACT_W] = {TS_TRDAACT_W{1'b1}};
      tset_field_mask[TS_TWRAACT_LSB+:TS_TWRAACT_W] = {TS_TWRAACT_W{1'b1}};
      tset_field_mask[TS_TMRW_LSB+:TS_TMRW_W] = {TS_TMRW_W{1'b1}};
      tset_field_mask[TS_TMRD_LSB+:TS_TMRD_W] = {TS_TMRD_W{1'b1}};
      tset_field_mask[TS_TRFCAB_LSB+:TS_TRFCAB_W] = {TS_TRFCAB_W{1'b1}};
      tset_field_mask[TS_TRFCPB_LSB+:TS_TRFCPB_W] = {TS_TRFCPB_W{1'b1}};
      tset_field_mask[TS_TPBR2PBR_LSB+:TS_TPBR2PBR_W] = {TS_TPBR2PBR_W{1'b1}};
      tset_field_mask[TS_TPBR2ACT_LSB+:TS_TPBR2ACT_W] = {TS_TPBR2ACT_W{1'b1}};
      tset_field_mask[TS_TXP_LSB+:TS_TXP_W] = {TS_TXP_W{1'b1}};
      tset_field_mask[TS_TCKE_LSB+:TS_TCKE_W] = {TS_TCKE_W{1'b1}};
      tset_field_mask[TS_TSR_LSB+:TS_TSR_W] = {TS_TSR_W{1'b1}};
      tset_field_mask[TS_TXSR_LSB+:TS_TXSR_W] = {TS_TXSR_W{1'b1}};
      tset_field_mask[TS_TZQLAT_LSB+:TS_TZQLAT_W] = {TS_TZQLAT_W{1'b1}};
      tset_field_mask[TS_TZQCAL_LSB+:TS_TZQCAL_W] = {TS_TZQCAL_W{1'b1}};
      tset_field_mask[TS_TFC_LSB+:TS_TFC_W] = {TS_TFC_W{1'b1}};
      tset_field_mask[TS_WDLY_LSB+:TS_WDLY_W] = {TS_WDLY_W{1'b1}};
      tset_field_mask[TS_RDLY_LSB+:TS_RDLY_W] = {TS_RDLY_W{1'b1}};
      tset_field_mask[TS_RWIN_LSB+:TS_RWIN_W] = {TS_RWIN_W{1'b1}};
      tset_field_mask[TS_CAACT_LSB+:TS_CAACT_W] = {TS_CAACT_W{1'b1}};
      tset_field_mask[TS_CACOL_LSB+:TS_CACOL_W] = {TS_CACOL_W{1'b1}};
      tset_field_mask[TS_CAPRE_LSB+:TS_CAPRE_W] = {TS_CAPRE_W{1'b1}};
      tset_field_mask[TS_CAREF_LSB+:TS_CAREF_W] = {TS_CAREF_W{1'b1}};
      tset_field_mask[TS_CAMR_LSB+:TS_CAMR_W] = {TS_CAMR_W{1'b1}};
      tset_field_mask[TS_CAOTH_LSB+:TS_CAOTH_W] = {TS_CAOTH_W{1'b1}};
      tset_field_mask[TS_TICK_LSB+:TS_TICK_W] = {TS_TICK_W{1'b1}};
      tset_field_mask[TS_REFIAB_LSB+:TS_REFIAB_W] = {TS_REFIAB_W{1'b1}};
      tset_field_mask[TS_REFIPB_LSB+:TS_REFIPB_W] = {TS_REFIPB_W{1'b1}};
      tset_field_mask[TS_MRCNT_LSB+:TS_MRCNT_W] = {TS_MRCNT_W{1'b1}};
    end
  endfunction

  localparam [TSET_W-1:0] TSET_MASK = tset_field_mask({TSET_W{1'b0}});

  // --------------------------------------------------------------------------
  // Shadow and committed copies
  // --------------------------------------------------------------------------
  reg [NUM_SETS*TSET_W-1:0] regs_shadow_q;
  reg [NUM_SETS*MR_W-1:0] regs_shadow_mr_q;
  reg [NUM_SETS*TSET_W-1:0] regs_commit_q;
  reg [NUM_SETS*MR_W-1:0] regs_commit_mr_q;

  wire [WORD_W-1:0] regs_wr_tmask = TSET_MASK[regs_wr_entry*WORD_W+:WORD_W] & regs_strb_mask;
  wire [MR_ENTRY_W-1:0] regs_wr_mrmask = regs_strb_mask[MR_ENTRY_W-1:0];
  integer tset_idx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_shadow_q    <= {NUM_SETS{TSET_RESET}};
      regs_shadow_mr_q <= {NUM_SETS{MR_RESET}};
    end else begin
      if (regs_wr_timing) begin
        regs_shadow_q[{regs_wr_set, regs_wr_entry}*WORD_W+:WORD_W] <=
            (regs_shadow_q[{regs_wr_set, regs_wr_entry}*WORD_W+:WORD_W] & ~regs_wr_tmask) |
            (apb_pwdata & regs_wr_tmask);
      end

      if (regs_wr_mr) begin
        regs_shadow_mr_q[{regs_wr_set, regs_wr_entry}*MR_ENTRY_W+:MR_ENTRY_W] <=
            (regs_shadow_mr_q[{regs_wr_set, regs_wr_entry}*MR_ENTRY_W+:MR_ENTRY_W] &
             ~regs_wr_mrmask) | (apb_pwdata[MR_ENTRY_W-1:0] & regs_wr_mrmask);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_commit_q    <= {NUM_SETS{TSET_RESET}};
      regs_commit_mr_q <= {NUM_SETS{MR_RESET}};
    end else begin
      for (tset_idx = 0; tset_idx < NUM_SETS; tset_idx = tset_idx + 1) begin
        if (regs_commit_now[tset_idx]) begin
          regs_commit_q[tset_idx*TSET_W+:TSET_W] <= regs_shadow_q[tset_idx*TSET_W+:TSET_W];
          regs_commit_mr_q[tset_idx*MR_W+:MR_W]  <= regs_shadow_mr_q[tset_idx*MR_W+:MR_W];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Active and target copies
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tset_active <= TSET_RESET;
      tset_swap   <= 1'b0;
      active_fsp  <= {MDC_FSP_W{1'b0}};
      tset_target <= TSET_RESET;
    end else begin
      tset_swap   <= regs_load_active;
      tset_target <= regs_commit_q[regs_target_next*TSET_W+:TSET_W];

      if (regs_load_active) begin
        tset_active <= regs_commit_q[regs_load_fsp*TSET_W+:TSET_W];
        active_fsp  <= regs_load_fsp;
      end
    end
  end

  genvar mr_ch;
  generate
    for (mr_ch = 0; mr_ch < NUM_CH; mr_ch = mr_ch + 1) begin : g_mr_read
      wire [TSET_MR_IDX_W-1:0] mr_idx = seq_mr_idx[mr_ch*TSET_MR_IDX_W+:TSET_MR_IDX_W];
      assign seq_mr_entry[mr_ch*MR_ENTRY_W+:MR_ENTRY_W] =
          regs_commit_mr_q[{regs_mr_set, mr_idx}*MR_ENTRY_W+:MR_ENTRY_W];
    end
  endgenerate

  assign seq_mr_count = regs_commit_q[regs_mr_set*TSET_W+TS_MRCNT_LSB+:TS_MRCNT_W];

  // --------------------------------------------------------------------------
  // Read port
  // --------------------------------------------------------------------------
  reg [TSET_W-1:0] regs_rd_timing;
  reg [MR_W-1:0] regs_rd_mr;
  wire [TSET_MR_IDX_W-1:0] regs_rd_entry = regs_rd_word[TSET_MR_IDX_W-1:0];

  always @(*) begin
    regs_rd_timing = regs_rd_commit ? regs_commit_q[regs_rd_set*TSET_W+:TSET_W] :
                     regs_shadow_q[regs_rd_set*TSET_W+:TSET_W];
    regs_rd_mr = regs_rd_commit ? regs_commit_mr_q[regs_rd_set*MR_W+:MR_W] :
                 regs_shadow_mr_q[regs_rd_set*MR_W+:MR_W];
    if (regs_rd_word < TSET_TIMING_WORDS) begin
      regs_tset_rdata = regs_rd_timing[regs_rd_entry*WORD_W+:WORD_W];
    end else begin
      regs_tset_rdata = {
        {(WORD_W - MR_ENTRY_W) {1'b0}}, regs_rd_mr[regs_rd_entry*MR_ENTRY_W+:MR_ENTRY_W]
      };
    end
  end

endmodule
