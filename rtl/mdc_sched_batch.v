// ============================================================================
// mdc_sched_batch.v : read and write batch direction
// ============================================================================

module mdc_sched_batch #(
    parameter DEPTH = 48
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Configuration
    // ------------------------------------------------------------------------
    input wire [31:0] cfg_sched0,

    // ------------------------------------------------------------------------
    // Queue state
    // ------------------------------------------------------------------------
    input wire [DEPTH-1:0] txq_ready,
    input wire [DEPTH-1:0] txq_depblk,
    input wire [DEPTH-1:0] txq_rd_eff,
    input wire [DEPTH-1:0] txq_wr_eff,
    input wire [      6:0] txq_wcount,
    input wire             txq_wr_starved,
    input wire             txq_urg_wait,

    // ------------------------------------------------------------------------
    // Direction of the oldest starved entry, from the heads' flops
    // ------------------------------------------------------------------------
    input wire first_rd,
    input wire first_wr,

    // ------------------------------------------------------------------------
    // Slot broadcast
    // ------------------------------------------------------------------------
    input wire slot_col,

    // ------------------------------------------------------------------------
    // Direction
    // ------------------------------------------------------------------------
    output reg  sched_dir_write,
    output wire sched_dir_next,
    output reg  sched_turn
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mdc_defs.vh"
  `include "mdc_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LEN_W = SCHED_CNT_W + 1;
  localparam [LEN_W-1:0] LEN_MAX = {LEN_W{1'b1}};

  wire [SCHED_CNT_W-1:0] cfg_wr_hi = cfg_sched0[SCHED_WR_HI_LSB+:SCHED_CNT_W];
  wire [SCHED_CNT_W-1:0] cfg_wr_lo = cfg_sched0[SCHED_WR_LO_LSB+:SCHED_CNT_W];
  wire [SCHED_CNT_W-1:0] cfg_batch_min = cfg_sched0[SCHED_BATCH_MIN_LSB+:SCHED_CNT_W];
  wire [SCHED_CNT_W-1:0] cfg_batch_max = cfg_sched0[SCHED_BATCH_MAX_LSB+:SCHED_CNT_W];
  wire unused_fields = &{1'b0, cfg_sched0[31:30], cfg_sched0[23:22], cfg_sched0[15:14],
                         cfg_sched0[7:6]};

  // ==========================================================================
  // Eligible work per direction
  // ==========================================================================

  reg batch_elig_rd_q;
  reg batch_elig_wr_q;
  reg [LEN_W-1:0] batch_len_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      batch_elig_rd_q <= 1'b0;
      batch_elig_wr_q <= 1'b0;
    end else begin
      batch_elig_rd_q <= |(txq_ready & ~txq_depblk & txq_rd_eff);
      batch_elig_wr_q <= |(txq_ready & ~txq_depblk & txq_wr_eff);
    end
  end

  // ==========================================================================
  // Switch conditions
  // ==========================================================================

  wire past_min = (batch_len_q >= {1'b0, cfg_batch_min});
  wire limit_on = (cfg_batch_max != {SCHED_CNT_W{1'b0}});
  wire at_max = past_min && limit_on && (batch_len_q >= {1'b0, cfg_batch_max});
  wire high_water = ({1'b0, txq_wcount} >= {2'b0, cfg_wr_hi});
  wire low_water = ({1'b0, txq_wcount} <= {2'b0, cfg_wr_lo});

  // The oldest starved entry ends the batch of the other direction and holds
  // the direction at its own until it has issued (section 11.3). Each hold
  // also keeps the batch from ending for any other reason.
  wire to_write = batch_elig_wr_q && (first_wr || (past_min && high_water) || at_max ||
      !batch_elig_rd_q);
  wire to_read = batch_elig_rd_q && (first_rd || (past_min && low_water) || at_max ||
      !batch_elig_wr_q || (txq_urg_wait && !txq_wr_starved));
  wire hold_read = first_rd;
  wire hold_write = first_wr;
  wire switch_now = sched_dir_write ? (to_read && !hold_write) : (to_write && !hold_read);

  assign sched_dir_next = sched_dir_write ^ switch_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_dir_write <= 1'b0;
      sched_turn <= 1'b0;
      batch_len_q <= {LEN_W{1'b0}};
    end else begin
      sched_turn <= switch_now;
      if (switch_now) begin
        sched_dir_write <= !sched_dir_write;
        batch_len_q <= {LEN_W{1'b0}};
      end else if (slot_col && (batch_len_q != LEN_MAX)) begin
        batch_len_q <= batch_len_q + 1'b1;
      end
    end
  end

endmodule
