// ============================================================================
// mdc_regs_cfg.v : configuration and QoS registers
// ============================================================================

// The port list is declared in the body so that the widths can use the
// localparams of the include files.
module mdc_regs_cfg (
    clk,
    rst_n,
    regs_wr_fire,
    regs_addr_q,
    apb_pwdata,
    regs_strb_mask,
    regs_rd_addr,
    regs_cfg_rdata,
    regs_qos_rdata,
    regs_cfg_words,
    cfg_qos
);

  `include "mdc_defs.vh"
  `include "mdc_regmap.vh"

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam WORD_W = 32;
  localparam CFG_WORDS = 16;
  localparam QOS_WORDS = MDC_NUM_PORTS;
  localparam QOS_W = QOS_WORDS * WORD_W;
  localparam CFG_IDX_W = $clog2(CFG_WORDS);
  localparam QOS_IDX_W = $clog2(QOS_WORDS);

  // Writable bits and reset values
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
    32'h200C_1020,
    32'h0800_2004,
    32'h0000_0000,
    32'h0000_0000,
    32'h0908_0706,
    32'h0010_0A02
  };
  localparam [QOS_W-1:0] QOS_MASK = {QOS_W{1'b1}};
  localparam [QOS_W-1:0] QOS_RESET = {QOS_WORDS{32'h0200_1040}};

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire regs_wr_fire;
  input wire [MDC_APB_ADDR_W-1:0] regs_addr_q;
  input wire [WORD_W-1:0] apb_pwdata;
  input wire [WORD_W-1:0] regs_strb_mask;
  // The range decode stays with the read mux, so only the word bits are used
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MDC_APB_ADDR_W-1:0] regs_rd_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [WORD_W-1:0] regs_cfg_rdata;
  output wire [WORD_W-1:0] regs_qos_rdata;

  output wire [CFG_WORDS*WORD_W-1:0] regs_cfg_words;
  output wire [QOS_W-1:0] cfg_qos;

  // --------------------------------------------------------------------------
  // Configuration words
  // --------------------------------------------------------------------------
  reg [CFG_WORDS*WORD_W-1:0] regs_cfg_q;
  reg [QOS_W-1:0] regs_qos_q;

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

  assign regs_cfg_words = regs_cfg_q;
  assign cfg_qos        = regs_qos_q;

  // Read port
  wire [CFG_IDX_W-1:0] regs_cfg_rd_idx = regs_rd_addr[CFG_IDX_W+1:2] - REG_AMAP0[CFG_IDX_W+1:2];
  wire [QOS_IDX_W-1:0] regs_qos_rd_idx = regs_rd_addr[QOS_IDX_W+1:2] - REG_QOS_P0[QOS_IDX_W+1:2];

  assign regs_cfg_rdata = regs_cfg_q[regs_cfg_rd_idx*WORD_W+:WORD_W];
  assign regs_qos_rdata = regs_qos_q[regs_qos_rd_idx*WORD_W+:WORD_W];

endmodule
