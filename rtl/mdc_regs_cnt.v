// ============================================================================
// mdc_regs_cnt.v : per-channel command event counters
// ============================================================================

// The port list is declared in the body so that the widths can use the
// localparams of the include files.
module mdc_regs_cnt #(
    parameter NUM_CH = 2
) (
    clk,
    rst_n,
    regs_cnt_clear,
    phy_cmd_valid,
    phy_cmd_op,
    ev_oos,
    regs_cnt_rd_ch,
    regs_cnt_rd_sel,
    regs_cnt_rdata
);

  `include "mdc_defs.vh"
  `include "mdc_regmap.vh"

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam CNT_W = 32;
  localparam NUM_CNT = NUM_CH * CNT_NUM;
  localparam CNT_STRIDE_SHIFT = $clog2(REG_CNT_STRIDE);
  localparam CNT_CH_W = MDC_APB_ADDR_W - 2 - CNT_STRIDE_SHIFT;
  localparam CNT_SEL_W = $clog2(CNT_NUM);

  // Counter slots inside one channel block
  localparam CNT_IDX_RD = 0;
  localparam CNT_IDX_WR = 1;
  localparam CNT_IDX_ACT = 2;
  localparam CNT_IDX_PRE = 3;
  localparam CNT_IDX_REF = 4;
  localparam CNT_IDX_TURN = 5;
  localparam CNT_IDX_OOS = 6;
  localparam CNT_IDX_MWR = 7;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire regs_cnt_clear;
  input wire [NUM_CH-1:0] phy_cmd_valid;
  input wire [NUM_CH*MDC_OP_W-1:0] phy_cmd_op;
  input wire [NUM_CH-1:0] ev_oos;
  input wire [CNT_CH_W-1:0] regs_cnt_rd_ch;
  input wire [CNT_SEL_W-1:0] regs_cnt_rd_sel;
  output wire [CNT_W-1:0] regs_cnt_rdata;

  // --------------------------------------------------------------------------
  // Event counters
  // --------------------------------------------------------------------------
  reg [NUM_CNT-1:0] regs_cnt_ev_q;
  reg [NUM_CNT*CNT_W-1:0] regs_cnt_q;
  reg [NUM_CH-1:0] regs_dir_valid_q;
  reg [NUM_CH-1:0] regs_dir_write_q;

  // Command-bus events are registered once before the increment. A clear
  // also drops the registered events, so nothing up to and including the
  // cycle of the clearing write is counted.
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

  assign regs_cnt_rdata = regs_cnt_q[{regs_cnt_rd_ch, regs_cnt_rd_sel}*CNT_W+:CNT_W];

endmodule
