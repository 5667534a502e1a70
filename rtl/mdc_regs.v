// ============================================================================
// mdc_regs.v : APB4 register block, timing sets and counters
// ============================================================================

// The port list is declared in the body so that the widths can use the
// localparams of the include files.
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
    st_temp_code,
    ev_oos,
    ev_temp_high,
    ev_ref_unmet,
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
  localparam NUM_SETS = MDC_NUM_FSP;
  localparam MR_ENTRY_W = TS_MR_ADDR_LSB + TS_MR_ADDR_W;
  localparam MR_W = TSET_MR_ENTRIES * MR_ENTRY_W;
  localparam CFG_WORDS = 16;
  localparam QOS_WORDS = MDC_NUM_PORTS;
  localparam QOS_W = QOS_WORDS * WORD_W;
  localparam CNT_W = 32;
  localparam NUM_CNT = NUM_CH * CNT_NUM;
  localparam TEMP_W = 3;
  localparam PSTATE_W = 2;
  localparam WORD_IDX_W = $clog2(TSET_WORDS);
  localparam CNT_STRIDE_SHIFT = $clog2(REG_CNT_STRIDE);
  localparam CNT_CH_W = MDC_APB_ADDR_W - 2 - CNT_STRIDE_SHIFT;
  localparam CNT_SEL_W = $clog2(CNT_NUM);
  localparam CFG_IDX_W = $clog2(CFG_WORDS);
  localparam QOS_IDX_W = $clog2(QOS_WORDS);

  // Counter slots inside one channel block
  localparam CNT_IDX_RD = 0;
  localparam CNT_IDX_WR = 1;
  localparam CNT_IDX_ACT = 2;
  localparam CNT_IDX_PRE = 3;
  localparam CNT_IDX_REF = 4;
  localparam CNT_IDX_TURN = 5;
  localparam CNT_IDX_OOS = 6;
  localparam CNT_IDX_MWR = 7;

  // Writable bits and reset values of the global registers
  localparam [WORD_W-1:0] CTRL_MASK = 32'h0000_0FFE;
  localparam [WORD_W-1:0] CTRL_RESET = 32'h0000_0000;
  localparam [IRQ_W-1:0] IRQ_MASK = {IRQ_W{1'b1}};

  // AMAP0 first, MAINT_WIN last
  localparam [CFG_WORDS*WORD_W-1:0] CFG_MASK = {
    32'h00FF_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'h000F_FFFF,
    32'h0000_FFFF,
    32'h0000_01FF,
    32'h0000_0303,
    32'h3F3F_3F3F,
    32'hFFFF_3F3F,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'h1F1F_1F1F,
    32'h001F_1F1F
  };
  localparam [CFG_WORDS*WORD_W-1:0] CFG_RESET = {
    32'h0001_0101,
    32'h0100_0400,
    32'h0100_0400,
    32'hFFFF_FFFF,
    32'h1000_0040,
    32'h1112_4888,
    32'h0006_0010,
    32'h0000_2088,
    32'h0000_0140,
    32'h0000_0202,
    32'h200C_0818,
    32'h0800_2004,
    32'h0000_0000,
    32'h0000_0000,
    32'h0908_0706,
    32'h0010_0A02
  };
  localparam [QOS_W-1:0] QOS_MASK = {QOS_W{1'b1}};
  localparam [QOS_W-1:0] QOS_RESET = {QOS_WORDS{32'h0200_1040}};
  localparam [TSET_W-1:0] TSET_RESET = {TSET_W{1'b0}};
  localparam [MR_W-1:0] MR_RESET = {MR_W{1'b0}};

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

  output reg [TSET_W-1:0] tset_active;
  output reg tset_swap;
  output reg [MDC_FSP_W-1:0] active_fsp;
  output reg init_done;

  output reg init_req;
  output reg switch_req;
  output reg [MDC_FSP_W-1:0] switch_target;
  input wire seq_ready;
  input wire seq_busy;
  input wire seq_swap;
  input wire [MDC_FSP_W-1:0] seq_swap_fsp;
  input wire seq_init_done;
  input wire seq_switch_done;
  output reg [TSET_W-1:0] tset_target;
  input wire [NUM_CH*TSET_MR_IDX_W-1:0] seq_mr_idx;
  output wire [NUM_CH*MR_ENTRY_W-1:0] seq_mr_entry;
  output wire [TS_MRCNT_W-1:0] seq_mr_count;

  input wire [NUM_CH*PSTATE_W-1:0] st_pstate;
  input wire [NUM_CH-1:0] st_oos;
  input wire [NUM_CH-1:0] st_train_busy;
  input wire [NUM_CH-1:0] st_ref_unmet;
  input wire [NUM_CH*TEMP_W-1:0] st_temp_code;
  input wire [NUM_CH-1:0] ev_oos;
  input wire [NUM_CH-1:0] ev_temp_high;
  input wire [NUM_CH-1:0] ev_ref_unmet;
  input wire [NUM_CH-1:0] ev_train_done;
  input wire ev_decerr;
  input wire ev_slverr;

  input wire [NUM_CH-1:0] phy_cmd_valid;
  input wire [NUM_CH*MDC_OP_W-1:0] phy_cmd_op;

  output wire irq;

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
  // State
  // --------------------------------------------------------------------------
  reg regs_live_q;
  reg [MDC_APB_ADDR_W-1:0] regs_addr_q;
  reg regs_err_q;
  reg [WORD_W-1:0] regs_rdata_q;

  reg [WORD_W-1:0] regs_ctrl_q;
  reg [CFG_WORDS*WORD_W-1:0] regs_cfg_q;
  reg [QOS_W-1:0] regs_qos_q;
  reg [IRQ_W-1:0] regs_irq_status_q;
  reg [IRQ_W-1:0] regs_irq_enable_q;

  reg regs_init_busy_q;
  reg [MDC_FSP_W-1:0] regs_init_fsp_q;
  reg regs_switch_run_q;
  reg [NUM_SETS-1:0] regs_held_q;
  reg regs_sw_count_on_q;
  reg regs_sw_swapped_q;
  reg [SWITCH_CYC_W-1:0] regs_sw_count_q;
  reg [SWITCH_CYC_W-1:0] regs_switch_cyc_q;

  reg [NUM_SETS*TSET_W-1:0] regs_shadow_q;
  reg [NUM_SETS*MR_W-1:0] regs_shadow_mr_q;
  reg [NUM_SETS*TSET_W-1:0] regs_commit_q;
  reg [NUM_SETS*MR_W-1:0] regs_commit_mr_q;

  reg [NUM_CNT-1:0] regs_cnt_ev_q;
  reg [NUM_CNT*CNT_W-1:0] regs_cnt_q;
  reg [NUM_CH-1:0] regs_dir_valid_q;
  reg [NUM_CH-1:0] regs_dir_write_q;

  // --------------------------------------------------------------------------
  // Address decode
  // --------------------------------------------------------------------------
  // Classes returned by regs_decode
  localparam [1:0] ACC_NONE = 2'd0;
  localparam [1:0] ACC_RO = 2'd1;
  localparam [1:0] ACC_RW = 2'd2;

  function [1:0] regs_decode;
    input [MDC_APB_ADDR_W-1:2] word;
    reg [MDC_APB_ADDR_W-1:0] word_addr;
    begin
      word_addr   = {word, 2'b00};
      regs_decode = ACC_NONE;
      case (word_addr)
        REG_ID, REG_STATUS, REG_TEMP_STATUS, REG_SWITCH_CYC: regs_decode = ACC_RO;
        REG_CTRL, REG_FSP_SWITCH, REG_COMMIT, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_CNT_CTRL:
        regs_decode = ACC_RW;
        default: regs_decode = ACC_NONE;
      endcase
      if (word_addr >= REG_AMAP0 && word_addr <= REG_MAINT_WIN) begin
        regs_decode = ACC_RW;
      end
      if (word_addr >= REG_QOS_P0 && word_addr <= REG_QOS_P3) begin
        regs_decode = ACC_RW;
      end
      if (word_addr >= REG_CNT_BASE && word_addr < REG_CNT_BASE + NUM_CH * REG_CNT_STRIDE &&
          word_addr[CNT_STRIDE_SHIFT-1:0] < CNT_NUM * 4) begin
        regs_decode = ACC_RO;
      end
      if (word_addr >= REG_TSET_SHADOW && word_addr < REG_TSET_COMMIT) begin
        regs_decode = ACC_RW;
      end
      if (word_addr >= REG_TSET_COMMIT && word_addr < REG_TSET_COMMIT + NUM_SETS * REG_TSET_STRIDE) begin
        regs_decode = ACC_RO;
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // APB4 handshake
  // --------------------------------------------------------------------------
  wire regs_setup = apb_psel & ~apb_penable;
  wire regs_access = apb_psel & apb_penable;
  wire [1:0] regs_setup_class = regs_decode(apb_paddr[MDC_APB_ADDR_W-1:2]);
  wire regs_setup_err = (regs_setup_class == ACC_NONE) |
                        (apb_pwrite & (regs_setup_class == ACC_RO)) |
                        (apb_pwrite & ~apb_pprot[0]);

  // Write targets, decoded from the address held since the setup phase
  wire [WORD_IDX_W-1:0] regs_wr_word = regs_addr_q[WORD_IDX_W+1:2];
  wire [MDC_FSP_W-1:0] regs_wr_set = regs_addr_q[WORD_IDX_W+2+:MDC_FSP_W];
  wire regs_wr_shadow = (regs_addr_q & ~(REG_TSET_COMMIT - REG_TSET_SHADOW - 1)) == REG_TSET_SHADOW;

  wire regs_stall = apb_pwrite & ~regs_err_q & regs_wr_shadow & regs_held_q[regs_wr_set];
  assign apb_pready  = regs_live_q & regs_access & ~regs_stall;
  assign apb_pslverr = apb_pready & regs_err_q;
  assign apb_prdata  = regs_rdata_q;

  wire regs_wr_fire = apb_pready & apb_pwrite & ~regs_err_q;

  wire [WORD_W-1:0] regs_strb_mask = {
    {8{apb_pstrb[3]}}, {8{apb_pstrb[2]}}, {8{apb_pstrb[1]}}, {8{apb_pstrb[0]}}
  };

  wire regs_wr_ctrl = regs_wr_fire & (regs_addr_q == REG_CTRL);
  wire regs_wr_fsw = regs_wr_fire & (regs_addr_q == REG_FSP_SWITCH) & apb_pstrb[0];
  wire regs_wr_commit = regs_wr_fire & (regs_addr_q == REG_COMMIT) & apb_pstrb[0];
  wire regs_wr_irq_status = regs_wr_fire & (regs_addr_q == REG_IRQ_STATUS);
  wire regs_wr_irq_enable = regs_wr_fire & (regs_addr_q == REG_IRQ_ENABLE);
  wire regs_wr_cnt_ctrl = regs_wr_fire & (regs_addr_q == REG_CNT_CTRL) & apb_pstrb[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_live_q <= 1'b0;
      regs_addr_q <= {MDC_APB_ADDR_W{1'b0}};
      regs_err_q  <= 1'b0;
    end else begin
      regs_live_q <= 1'b1;
      if (regs_setup) begin
        regs_addr_q <= {apb_paddr[MDC_APB_ADDR_W-1:2], 2'b00};
        regs_err_q  <= regs_setup_err;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Control and initialization
  // --------------------------------------------------------------------------
  wire [WORD_W-1:0] regs_ctrl_new = ((regs_ctrl_q & ~regs_strb_mask) |
                                     (apb_pwdata & regs_strb_mask)) & CTRL_MASK;
  wire regs_init_start = regs_wr_ctrl & apb_pstrb[0] & apb_pwdata[CTRL_INIT_START] &
                         ~regs_init_busy_q & ~init_done;
  wire regs_skip_load = regs_init_start & regs_ctrl_new[CTRL_SKIP_INIT];
  wire [MDC_FSP_W-1:0] regs_boot_fsp = regs_ctrl_new[CTRL_BOOT_FSP_LSB+:MDC_FSP_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_ctrl_q      <= CTRL_RESET;
      regs_init_busy_q <= 1'b0;
      regs_init_fsp_q  <= {MDC_FSP_W{1'b0}};
      init_req         <= 1'b0;
      init_done        <= 1'b0;
    end else begin
      init_req <= regs_init_start & ~regs_ctrl_new[CTRL_SKIP_INIT];

      if (regs_wr_ctrl) begin
        regs_ctrl_q <= regs_ctrl_new;
      end

      if (regs_init_start) begin
        regs_init_fsp_q <= regs_boot_fsp;
      end

      if (regs_init_start & ~regs_ctrl_new[CTRL_SKIP_INIT]) begin
        regs_init_busy_q <= 1'b1;
      end else if (seq_init_done) begin
        regs_init_busy_q <= 1'b0;
      end

      if (regs_skip_load | seq_init_done) begin
        init_done <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Set-point switch request
  // --------------------------------------------------------------------------
  wire regs_switch_ok = seq_ready & init_done & ~seq_busy & ~regs_switch_run_q;
  wire regs_switch_accept = regs_wr_fsw & regs_switch_ok;
  wire regs_switch_refuse = regs_wr_fsw & ~regs_switch_ok;
  wire regs_switch_busy = regs_switch_run_q | seq_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      switch_req        <= 1'b0;
      switch_target     <= {MDC_FSP_W{1'b0}};
      regs_switch_run_q <= 1'b0;
    end else begin
      switch_req <= regs_switch_accept;

      if (regs_switch_accept) begin
        switch_target <= apb_pwdata[FSW_TARGET_LSB+:MDC_FSP_W];
      end

      if (regs_switch_accept) begin
        regs_switch_run_q <= 1'b1;
      end else if (seq_switch_done) begin
        regs_switch_run_q <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Switch cycle count
  // --------------------------------------------------------------------------
  // The count reads 0 in the accepting access phase and ends at the first
  // command on either slot after the swap, which can come after the switch
  // has finished.
  wire regs_sw_first_cmd = regs_sw_count_on_q & regs_sw_swapped_q & (|phy_cmd_valid);
  wire regs_sw_count_max = &regs_sw_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_sw_count_on_q <= 1'b0;
      regs_sw_swapped_q  <= 1'b0;
      regs_sw_count_q    <= {SWITCH_CYC_W{1'b0}};
      regs_switch_cyc_q  <= {SWITCH_CYC_W{1'b0}};
    end else begin
      if (regs_switch_accept) begin
        regs_sw_count_on_q <= 1'b1;
        regs_sw_swapped_q  <= 1'b0;
        regs_sw_count_q    <= {{(SWITCH_CYC_W - 1) {1'b0}}, 1'b1};
      end else if (regs_sw_first_cmd) begin
        regs_sw_count_on_q <= 1'b0;
        regs_switch_cyc_q  <= regs_sw_count_q;
      end else if (regs_sw_count_on_q) begin
        if (seq_swap) regs_sw_swapped_q <= 1'b1;
        if (!regs_sw_count_max) regs_sw_count_q <= regs_sw_count_q + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Commit and hold
  // --------------------------------------------------------------------------
  // A commit to the switch target, or to the boot set during initialization,
  // is held and applied in the first cycle the sequence no longer runs. The
  // cycle of the done pulse already counts as finished, so a commit written
  // in that cycle is not held.
  wire regs_switch_live = regs_switch_busy & ~seq_switch_done;
  wire regs_init_live = regs_init_busy_q & ~seq_init_done;
  wire [NUM_SETS-1:0] regs_commit_mask = {NUM_SETS{regs_wr_commit}} &
                                         apb_pwdata[COMMIT_SET_LSB+:NUM_SETS];
  reg [NUM_SETS-1:0] regs_hold_now;
  reg [NUM_SETS-1:0] regs_commit_now;
  integer set_idx;

  always @(*) begin
    for (set_idx = 0; set_idx < NUM_SETS; set_idx = set_idx + 1) begin
      regs_hold_now[set_idx] = (regs_switch_live & (switch_target == set_idx[MDC_FSP_W-1:0])) |
                               (regs_init_live & (regs_init_fsp_q == set_idx[MDC_FSP_W-1:0]));
      regs_commit_now[set_idx] = (regs_commit_mask[set_idx] | regs_held_q[set_idx]) &
                                 ~regs_hold_now[set_idx];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_held_q <= {NUM_SETS{1'b0}};
    end else begin
      regs_held_q <= (regs_held_q | regs_commit_mask) & regs_hold_now;
    end
  end

  // --------------------------------------------------------------------------
  // Timing-set storage
  // --------------------------------------------------------------------------
  wire regs_wr_tset = regs_wr_fire & regs_wr_shadow;
  wire regs_wr_timing = regs_wr_tset & (regs_wr_word < TSET_TIMING_WORDS);
  wire regs_wr_mr = regs_wr_tset & (regs_wr_word >= TSET_TIMING_WORDS);
  wire [TSET_MR_IDX_W-1:0] regs_wr_entry = regs_wr_word[TSET_MR_IDX_W-1:0];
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
  wire regs_load_active = seq_swap | regs_skip_load;
  wire [MDC_FSP_W-1:0] regs_load_fsp = seq_swap ? seq_swap_fsp : regs_boot_fsp;
  wire [MDC_FSP_W-1:0] regs_target_next = regs_switch_accept ?
                                          apb_pwdata[FSW_TARGET_LSB+:MDC_FSP_W] : switch_target;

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

  // Mode-register table of the switch target, or of the boot set during init
  wire [MDC_FSP_W-1:0] regs_mr_set = regs_init_busy_q ? regs_init_fsp_q : switch_target;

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
  // Configuration words
  // --------------------------------------------------------------------------
  wire [CFG_IDX_W-1:0] regs_cfg_wr_idx = regs_addr_q[CFG_IDX_W+1:2] - REG_AMAP0[CFG_IDX_W+1:2];
  wire [QOS_IDX_W-1:0] regs_qos_wr_idx = regs_addr_q[QOS_IDX_W+1:2] - REG_QOS_P0[QOS_IDX_W+1:2];
  wire regs_wr_cfg = regs_wr_fire & (regs_addr_q >= REG_AMAP0) & (regs_addr_q <= REG_MAINT_WIN);
  wire regs_wr_qos = regs_wr_fire & (regs_addr_q >= REG_QOS_P0) & (regs_addr_q <= REG_QOS_P3);
  wire [WORD_W-1:0] regs_cfg_wmask = CFG_MASK[regs_cfg_wr_idx*WORD_W+:WORD_W] & regs_strb_mask;
  wire [WORD_W-1:0] regs_qos_wmask = QOS_MASK[regs_qos_wr_idx*WORD_W+:WORD_W] & regs_strb_mask;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_cfg_q <= CFG_RESET;
      regs_qos_q <= QOS_RESET;
    end else begin
      if (regs_wr_cfg) begin
        regs_cfg_q[regs_cfg_wr_idx*WORD_W+:WORD_W] <=
            (regs_cfg_q[regs_cfg_wr_idx*WORD_W+:WORD_W] & ~regs_cfg_wmask) |
            (apb_pwdata & regs_cfg_wmask);
      end

      if (regs_wr_qos) begin
        regs_qos_q[regs_qos_wr_idx*WORD_W+:WORD_W] <=
            (regs_qos_q[regs_qos_wr_idx*WORD_W+:WORD_W] & ~regs_qos_wmask) |
            (apb_pwdata & regs_qos_wmask);
      end
    end
  end

  assign cfg_ctrl       = regs_ctrl_q;
  assign cfg_amap0      = regs_cfg_q[0*WORD_W+:WORD_W];
  assign cfg_amap1      = regs_cfg_q[1*WORD_W+:WORD_W];
  assign cfg_amap_xor01 = regs_cfg_q[2*WORD_W+:WORD_W];
  assign cfg_amap_xor23 = regs_cfg_q[3*WORD_W+:WORD_W];
  assign cfg_txq        = regs_cfg_q[4*WORD_W+:WORD_W];
  assign cfg_sched0     = regs_cfg_q[5*WORD_W+:WORD_W];
  assign cfg_sched1     = regs_cfg_q[6*WORD_W+:WORD_W];
  assign cfg_phy        = regs_cfg_q[7*WORD_W+:WORD_W];
  assign cfg_ref0       = regs_cfg_q[8*WORD_W+:WORD_W];
  assign cfg_ref1       = regs_cfg_q[9*WORD_W+:WORD_W];
  assign cfg_ref_rate   = regs_cfg_q[10*WORD_W+:WORD_W];
  assign cfg_pwr0       = regs_cfg_q[11*WORD_W+:WORD_W];
  assign cfg_pwr1       = regs_cfg_q[12*WORD_W+:WORD_W];
  assign cfg_cal0       = regs_cfg_q[13*WORD_W+:WORD_W];
  assign cfg_cal1       = regs_cfg_q[14*WORD_W+:WORD_W];
  assign cfg_maint_win  = regs_cfg_q[15*WORD_W+:WORD_W];
  assign cfg_qos        = regs_qos_q;

  // --------------------------------------------------------------------------
  // Interrupts
  // --------------------------------------------------------------------------
  reg [IRQ_W-1:0] regs_irq_event;
  integer irq_ch;

  always @(*) begin
    regs_irq_event = {IRQ_W{1'b0}};
    regs_irq_event[IRQ_SWITCH_DONE] = seq_switch_done;
    regs_irq_event[IRQ_SWITCH_REFUSED] = regs_switch_refuse;
    regs_irq_event[IRQ_INIT_DONE] = seq_init_done | regs_skip_load;
    regs_irq_event[IRQ_DECERR] = ev_decerr;
    regs_irq_event[IRQ_SLVERR] = ev_slverr;
    regs_irq_event[IRQ_TRAIN_DONE] = |ev_train_done;
    for (irq_ch = 0; irq_ch < NUM_CH; irq_ch = irq_ch + 1) begin
      regs_irq_event[IRQ_OOS_CH0+irq_ch]  = ev_oos[irq_ch];
      regs_irq_event[IRQ_TEMP_CH0+irq_ch] = ev_temp_high[irq_ch];
      regs_irq_event[IRQ_REF_UNMET_CH0+irq_ch] = ev_ref_unmet[irq_ch];
    end
  end

  wire [IRQ_W-1:0] regs_irq_clear = regs_wr_irq_status ? apb_pwdata[IRQ_W-1:0] &
                                    regs_strb_mask[IRQ_W-1:0] : {IRQ_W{1'b0}};
  wire [IRQ_W-1:0] regs_irq_en_mask = IRQ_MASK & regs_strb_mask[IRQ_W-1:0];

  // An event in the cycle of its W1C write wins, so no event is lost
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_irq_status_q <= {IRQ_W{1'b0}};
      regs_irq_enable_q <= {IRQ_W{1'b0}};
    end else begin
      regs_irq_status_q <= (regs_irq_status_q & ~regs_irq_clear) | regs_irq_event;

      if (regs_wr_irq_enable) begin
        regs_irq_enable_q <= (regs_irq_enable_q & ~regs_irq_en_mask) |
                             (apb_pwdata[IRQ_W-1:0] & regs_irq_en_mask);
      end
    end
  end

  assign irq = |(regs_irq_status_q & regs_irq_enable_q);

  // --------------------------------------------------------------------------
  // Event counters
  // --------------------------------------------------------------------------
  // Command-bus events are registered once before the increment. A clear
  // also drops the registered events, so nothing up to and including the
  // cycle of the clearing write is counted.
  wire regs_cnt_clear = regs_wr_cnt_ctrl & apb_pwdata[0];
  reg [NUM_CNT-1:0] regs_cnt_ev;
  reg [NUM_CH-1:0] regs_col_cmd;
  reg [NUM_CH-1:0] regs_col_write;
  reg [MDC_OP_W-1:0] regs_op;
  integer cnt_ch;
  integer dir_ch;
  integer cnt_idx;

  always @(*) begin
    regs_cnt_ev = {NUM_CNT{1'b0}};
    for (cnt_ch = 0; cnt_ch < NUM_CH; cnt_ch = cnt_ch + 1) begin
      regs_op = phy_cmd_op[cnt_ch*MDC_OP_W+:MDC_OP_W];
      regs_col_cmd[cnt_ch] = phy_cmd_valid[cnt_ch] &
                             ((regs_op == MDC_OP_RD) | (regs_op == MDC_OP_WR) |
                              (regs_op == MDC_OP_MWR));
      regs_col_write[cnt_ch] = regs_op != MDC_OP_RD;
      regs_cnt_ev[cnt_ch*CNT_NUM+CNT_IDX_RD] = phy_cmd_valid[cnt_ch] & (regs_op == MDC_OP_RD);
      regs_cnt_ev[cnt_ch*CNT_NUM+CNT_IDX_WR] = phy_cmd_valid[cnt_ch] &
                                               ((regs_op == MDC_OP_WR) | (regs_op == MDC_OP_MWR));
      regs_cnt_ev[cnt_ch*CNT_NUM+CNT_IDX_ACT] = phy_cmd_valid[cnt_ch] & (regs_op == MDC_OP_ACT);
      regs_cnt_ev[cnt_ch*CNT_NUM+CNT_IDX_PRE] = phy_cmd_valid[cnt_ch] &
                                                ((regs_op == MDC_OP_PRE) | (regs_op == MDC_OP_PREA));
      regs_cnt_ev[cnt_ch*CNT_NUM+CNT_IDX_REF] = phy_cmd_valid[cnt_ch] &
                                                ((regs_op == MDC_OP_REFAB) |
                                                 (regs_op == MDC_OP_REFPB));
      regs_cnt_ev[cnt_ch*CNT_NUM+CNT_IDX_TURN] = regs_col_cmd[cnt_ch] & regs_dir_valid_q[cnt_ch] &
                                                 (regs_col_write[cnt_ch] != regs_dir_write_q[cnt_ch]);
      regs_cnt_ev[cnt_ch*CNT_NUM+CNT_IDX_OOS] = ev_oos[cnt_ch];
      regs_cnt_ev[cnt_ch*CNT_NUM+CNT_IDX_MWR] = phy_cmd_valid[cnt_ch] & (regs_op == MDC_OP_MWR);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_cnt_ev_q    <= {NUM_CNT{1'b0}};
      regs_dir_valid_q <= {NUM_CH{1'b0}};
      regs_dir_write_q <= {NUM_CH{1'b0}};
    end else begin
      regs_cnt_ev_q <= regs_cnt_ev & ~{NUM_CNT{regs_cnt_clear}};
      for (dir_ch = 0; dir_ch < NUM_CH; dir_ch = dir_ch + 1) begin
        if (regs_col_cmd[dir_ch]) begin
          regs_dir_valid_q[dir_ch] <= 1'b1;
          regs_dir_write_q[dir_ch] <= regs_col_write[dir_ch];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_cnt_q <= {NUM_CNT * CNT_W{1'b0}};
    end else begin
      for (cnt_idx = 0; cnt_idx < NUM_CNT; cnt_idx = cnt_idx + 1) begin
        if (regs_cnt_clear) begin
          regs_cnt_q[cnt_idx*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
        end else if (regs_cnt_ev_q[cnt_idx]) begin
          regs_cnt_q[cnt_idx*CNT_W+:CNT_W] <= regs_cnt_q[cnt_idx*CNT_W+:CNT_W] + 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------
  // Read data is taken in the setup phase and held through the access phase.
  wire [WORD_W-1:0] regs_status = {
    {(WORD_W - STATUS_REF_UNMET_LSB - NUM_CH) {1'b0}},
    st_ref_unmet,
    {(STATUS_REF_UNMET_LSB - STATUS_TRAIN_BUSY_LSB - NUM_CH) {1'b0}},
    st_train_busy,
    {(STATUS_TRAIN_BUSY_LSB - STATUS_OOS_LSB - NUM_CH) {1'b0}},
    st_oos,
    {(STATUS_OOS_LSB - STATUS_PSTATE_LSB - NUM_CH * PSTATE_W) {1'b0}},
    st_pstate,
    {(STATUS_PSTATE_LSB - STATUS_INIT_BUSY - 1) {1'b0}},
    regs_init_busy_q,
    |regs_held_q,
    regs_switch_busy,
    active_fsp,
    init_done
  };

  wire [MDC_APB_ADDR_W-1:0] regs_rd_addr = {apb_paddr[MDC_APB_ADDR_W-1:2], 2'b00};
  wire [WORD_IDX_W-1:0] regs_rd_word = regs_rd_addr[WORD_IDX_W+1:2];
  wire [MDC_FSP_W-1:0] regs_rd_set = regs_rd_addr[WORD_IDX_W+2+:MDC_FSP_W];
  wire [TSET_MR_IDX_W-1:0] regs_rd_entry = regs_rd_word[TSET_MR_IDX_W-1:0];
  wire [CFG_IDX_W-1:0] regs_cfg_rd_idx = regs_rd_addr[CFG_IDX_W+1:2] - REG_AMAP0[CFG_IDX_W+1:2];
  wire [QOS_IDX_W-1:0] regs_qos_rd_idx = regs_rd_addr[QOS_IDX_W+1:2] - REG_QOS_P0[QOS_IDX_W+1:2];
  wire [CNT_CH_W-1:0] regs_cnt_rd_ch = regs_rd_addr[CNT_STRIDE_SHIFT+:CNT_CH_W] -
                                       REG_CNT_BASE[CNT_STRIDE_SHIFT+:CNT_CH_W];
  wire [CNT_SEL_W-1:0] regs_cnt_rd_sel = regs_rd_addr[CNT_SEL_W+1:2];
  reg [WORD_W-1:0] regs_rd_value;
  reg [TSET_W-1:0] regs_rd_timing;
  reg [MR_W-1:0] regs_rd_mr;

  always @(*) begin
    regs_rd_timing = regs_rd_addr[9] ? regs_commit_q[regs_rd_set*TSET_W+:TSET_W] :
                     regs_shadow_q[regs_rd_set*TSET_W+:TSET_W];
    regs_rd_mr = regs_rd_addr[9] ? regs_commit_mr_q[regs_rd_set*MR_W+:MR_W] :
                 regs_shadow_mr_q[regs_rd_set*MR_W+:MR_W];
    regs_rd_value = {WORD_W{1'b0}};

    case (regs_rd_addr)
      REG_ID:          regs_rd_value = MDC_ID_VALUE;
      REG_CTRL:        regs_rd_value = regs_ctrl_q;
      REG_STATUS:      regs_rd_value = regs_status;
      REG_FSP_SWITCH: begin
        regs_rd_value[FSW_TARGET_LSB+:MDC_FSP_W] = switch_target;
        regs_rd_value[FSW_BUSY] = regs_switch_busy;
      end
      REG_COMMIT:      regs_rd_value[COMMIT_SET_LSB+:NUM_SETS] = regs_held_q;
      REG_IRQ_STATUS:  regs_rd_value[IRQ_W-1:0] = regs_irq_status_q;
      REG_IRQ_ENABLE:  regs_rd_value[IRQ_W-1:0] = regs_irq_enable_q;
      REG_TEMP_STATUS: regs_rd_value[NUM_CH*TEMP_W-1:0] = st_temp_code;
      REG_SWITCH_CYC:  regs_rd_value[SWITCH_CYC_W-1:0] = regs_switch_cyc_q;
      default:         regs_rd_value = {WORD_W{1'b0}};
    endcase

    if (regs_rd_addr >= REG_AMAP0 && regs_rd_addr <= REG_MAINT_WIN) begin
      regs_rd_value = regs_cfg_q[regs_cfg_rd_idx*WORD_W+:WORD_W];
    end

    if (regs_rd_addr >= REG_QOS_P0 && regs_rd_addr <= REG_QOS_P3) begin
      regs_rd_value = regs_qos_q[regs_qos_rd_idx*WORD_W+:WORD_W];
    end

    if (regs_setup_class == ACC_RO && regs_rd_addr >= REG_CNT_BASE &&
        regs_rd_addr < REG_TSET_SHADOW) begin
      regs_rd_value = regs_cnt_q[{regs_cnt_rd_ch, regs_cnt_rd_sel}*CNT_W+:CNT_W];
    end

    if (regs_rd_addr >= REG_TSET_SHADOW && regs_rd_addr < REG_TSET_COMMIT + NUM_SETS * REG_TSET_STRIDE) begin
      if (regs_rd_word < TSET_TIMING_WORDS) begin
        regs_rd_value = regs_rd_timing[regs_rd_entry*WORD_W+:WORD_W];
      end else begin
        regs_rd_value = {
          {(WORD_W - MR_ENTRY_W) {1'b0}}, regs_rd_mr[regs_rd_entry*MR_ENTRY_W+:MR_ENTRY_W]
        };
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_rdata_q <= {WORD_W{1'b0}};
    end else if (regs_setup) begin
      regs_rdata_q <= (apb_pwrite | (regs_setup_class == ACC_NONE)) ? {WORD_W{1'b0}} :
                      regs_rd_value;
    end
  end

endmodule
