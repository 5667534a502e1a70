// ============================================================================
// mdc_refresh_progress.v : refresh progress condition terms
// ============================================================================

module mdc_refresh_progress (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Snapshot strobe of the programming check
    // ------------------------------------------------------------------------
    input wire load,

    // ------------------------------------------------------------------------
    // Configuration
    // ------------------------------------------------------------------------
    input wire [31:0] cfg_txq,
    input wire [31:0] cfg_sched0,
    input wire [11:0] tset_trfcab,
    input wire [11:0] tset_trfcpb,
    input wire [ 7:0] tset_trcd,
    input wire [ 7:0] tset_tras,
    input wire [ 7:0] tset_trc,
    input wire [ 7:0] tset_trppb,
    input wire [ 7:0] tset_trrd,
    input wire [ 7:0] tset_tfaw,
    input wire [ 7:0] tset_tccdl,
    input wire [ 7:0] tset_trtw,
    input wire [ 7:0] tset_twtrl,
    input wire [ 7:0] tset_tpbr2pbr,
    input wire [ 7:0] tset_tpbr2act,
    input wire [ 3:0] tset_rwin,
    input wire [ 1:0] tset_caact,
    input wire [ 1:0] tset_cacol,
    input wire [ 1:0] tset_capre,
    input wire [ 1:0] tset_caref,

    // ------------------------------------------------------------------------
    // All-bank close-out Cab of the deadline terms, valid from the fourth
    // cycle after load until the next load
    // ------------------------------------------------------------------------
    input wire [10:0] close_ab,

    // ------------------------------------------------------------------------
    // Terms, valid from the fifth cycle after load until the next load
    // ------------------------------------------------------------------------
    output reg [13:0] prog_ab_need,
    output reg        prog_pb_ok,
    output reg        prog_sched_ok
);

  `include "mdc_regmap.vh"

  localparam NEED_W = 14;
  localparam SPAN_W = 11;
  localparam PB_W = 15;

  // The constant of the all-bank row for reads and writes (20) and the
  // joining channel's cycles of C (8)
  localparam [NEED_W-1:0] AB_SLACK = 14'd28;

  // ==========================================================================
  // Field helpers
  // ==========================================================================

  function [7:0] max8;
    input [7:0] a;
    input [7:0] b;
    begin
      max8 = (a > b) ? a : b;
    end
  endfunction

  function [1:0] ca_cycles;
    input [1:0] field;
    begin
      ca_cycles = (field == 2'd0) ? 2'd1 : field;
    end
  endfunction

  wire [SCHED_CNT_W-1:0] cfg_batch_min = cfg_sched0[SCHED_BATCH_MIN_LSB+:SCHED_CNT_W];
  wire [SCHED_CNT_W-1:0] cfg_batch_max = cfg_sched0[SCHED_BATCH_MAX_LSB+:SCHED_CNT_W];
  wire [TXQ_STARVE_W-1:0] cfg_starve = cfg_txq[TXQ_STARVE_LSB+:TXQ_STARVE_W];
  wire unused_fields = &{1'b0, cfg_txq[15:0], cfg_sched0[31:30], cfg_sched0[23:22],
                         cfg_sched0[15:0]};

  // ==========================================================================
  // Stage 1: spacings, taken at the snapshot
  // ==========================================================================

  wire [7:0] col_gap = max8(
      max8(
          tset_tccdl, tset_twtrl
      ),
      max8(
          max8(tset_trtw, max8({4'd0, tset_rwin} + 8'd1, 8'd2)), {6'd0, ca_cycles(tset_cacol)})
  );
  wire [7:0] act_to_col = max8(tset_trcd, max8({6'd0, ca_cycles(tset_caact)}, 8'd2));
  wire [7:0] act_window = max8(tset_tfaw, tset_trc);
  wire [11:0] ab_open = (tset_trfcab > {4'd0, act_window}) ? tset_trfcab : {4'd0, act_window};
  wire [8:0] row_cycle = {1'b0, tset_tras} + {1'b0, tset_trppb};
  wire [7:0] act_gap = max8(tset_trrd, tset_tfaw);
  wire [11:0] pb_open = (tset_trfcpb > {4'd0, tset_trc}) ? tset_trfcpb : {4'd0, tset_trc};
  wire [SCHED_CNT_W-1:0] batch_long = (cfg_batch_min > cfg_batch_max) ? cfg_batch_min : cfg_batch_max;

  reg [7:0] prog_col_gap_s1;
  reg [7:0] prog_act_col_s1;
  reg [11:0] prog_ab_open_s1;
  reg [8:0] prog_row_s1;
  reg [7:0] prog_pb_step_s1;
  reg [7:0] prog_pb_wait_s1;
  reg [3:0] prog_pb_slots_s1;
  reg [11:0] prog_pb_open_s1;
  reg [SCHED_CNT_W:0] prog_batch_s1;
  reg prog_sched_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prog_col_gap_s1    <= 8'd0;
      prog_act_col_s1    <= 8'd0;
      prog_ab_open_s1    <= 12'd0;
      prog_row_s1        <= 9'd0;
      prog_pb_step_s1    <= 8'd0;
      prog_pb_wait_s1    <= 8'd0;
      prog_pb_slots_s1   <= 4'd0;
      prog_pb_open_s1    <= 12'd0;
      prog_batch_s1      <= {(SCHED_CNT_W + 1) {1'b0}};
      prog_sched_s1      <= 1'b0;
    end else if (load) begin
      prog_col_gap_s1 <= col_gap;
      prog_act_col_s1 <= act_to_col;
      prog_ab_open_s1 <= ab_open;
      prog_row_s1 <= (row_cycle > {1'b0, act_gap}) ? row_cycle : {1'b0, act_gap};
      prog_pb_step_s1 <= (tset_tpbr2pbr == 8'd0) ? 8'd1 : tset_tpbr2pbr;
      prog_pb_wait_s1 <= max8(tset_tpbr2act, act_gap);
      prog_pb_slots_s1 <= {1'b0, ca_cycles(tset_capre), 1'b0} + {2'd0, ca_cycles(tset_caref)};
      prog_pb_open_s1 <= pb_open;
      prog_batch_s1 <= {1'b0, batch_long} + 1'b1;
      prog_sched_s1    <= (cfg_starve != {TXQ_STARVE_W{1'b0}}) &&
          (cfg_batch_min != {SCHED_CNT_W{1'b0}}) && (cfg_batch_max != {SCHED_CNT_W{1'b0}});
    end
  end

  // ==========================================================================
  // Stage 2: sums and the batch product
  // ==========================================================================

  wire [12:0] ab_first_col = {1'b0, prog_ab_open_s1} + {5'd0, prog_act_col_s1};

  reg [12:0] prog_ab_first_s2;
  reg [NEED_W-1:0] prog_ab_row_s2;
  reg [SPAN_W-1:0] prog_pb_span_s2;
  reg prog_pb_hole_s2;
  reg [PB_W-1:0] prog_pb_fixed_s2;
  reg [PB_W-1:0] prog_pb_batch_s2;
  reg prog_sched_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prog_ab_first_s2 <= 13'd0;
      prog_ab_row_s2   <= {NEED_W{1'b0}};
      prog_pb_span_s2  <= {SPAN_W{1'b0}};
      prog_pb_hole_s2  <= 1'b0;
      prog_pb_fixed_s2 <= {PB_W{1'b0}};
      prog_pb_batch_s2 <= {PB_W{1'b0}};
      prog_sched_s2    <= 1'b0;
    end else begin
      prog_ab_first_s2 <= (ab_first_col > {5'd0, prog_col_gap_s1}) ? ab_first_col :
          {5'd0, prog_col_gap_s1};
      prog_ab_row_s2 <= {4'd0, prog_row_s1, 1'b0} + AB_SLACK;
      prog_pb_span_s2 <= {prog_pb_step_s1, 3'd0} - {3'd0, prog_pb_step_s1};
      prog_pb_hole_s2 <= {1'b0, prog_pb_step_s1} >= {1'b0, prog_pb_wait_s1} + {5'd0, prog_pb_slots_s1};
      prog_pb_fixed_s2 <= {3'd0, prog_pb_open_s1} + {7'd0, prog_pb_wait_s1} +
          {7'd0, prog_act_col_s1} + {10'd0, prog_pb_slots_s1, 1'b0};
      prog_pb_batch_s2 <= prog_batch_s1 * prog_col_gap_s1;
      prog_sched_s2 <= prog_sched_s1;
    end
  end

  // ==========================================================================
  // Stage 3: rows without the close-out
  // ==========================================================================

  wire [PB_W:0] pb_need = {1'b0, prog_pb_fixed_s2} + {1'b0, prog_pb_batch_s2};

  reg [NEED_W-1:0] prog_ab_base_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prog_ab_base_s3 <= {NEED_W{1'b0}};
      prog_pb_ok      <= 1'b0;
      prog_sched_ok   <= 1'b0;
    end else begin
      prog_ab_base_s3 <= prog_ab_row_s2 + {1'b0, prog_ab_first_s2};
      prog_pb_ok <= prog_pb_hole_s2 && ({{(PB_W + 1 - SPAN_W) {1'b0}}, prog_pb_span_s2} >= pb_need);
      prog_sched_ok <= prog_sched_s2;
    end
  end

  // ==========================================================================
  // Stage 4: the close-out C = 2 * Cab + 8 of both channels
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) prog_ab_need <= {NEED_W{1'b0}};
    else prog_ab_need <= prog_ab_base_s3 + {2'd0, close_ab, 1'b0};
  end

endmodule
