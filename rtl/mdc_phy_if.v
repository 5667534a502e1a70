// ============================================================================
// mdc_phy_if.v : command slot, write launch and read capture
// ============================================================================

module mdc_phy_if #(
    parameter LAUNCH_DEPTH  = 32,
    parameter CAPTURE_DEPTH = 24
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Configuration
    // ------------------------------------------------------------------------
    input wire         init_done,
    input wire [511:0] tset_active,
    input wire [ 31:0] cfg_phy,

    // ------------------------------------------------------------------------
    // Command slot
    // ------------------------------------------------------------------------
    input wire        slot_valid,
    input wire [ 4:0] slot_op,
    input wire [ 3:0] slot_bank,
    input wire [15:0] slot_row,
    input wire [ 5:0] slot_col,
    input wire        slot_ap,
    input wire [ 7:0] slot_mra,
    input wire [ 7:0] slot_mrop,
    input wire [ 1:0] slot_port,
    input wire [ 6:0] slot_bslot,
    input wire        slot_maint,
    input wire [ 1:0] slot_mreq,

    // ------------------------------------------------------------------------
    // PHY command port
    // ------------------------------------------------------------------------
    output wire        phy_cmd_valid,
    output wire [ 4:0] phy_cmd_op,
    output wire [ 3:0] phy_cmd_bank,
    output wire [15:0] phy_cmd_row,
    output wire [ 5:0] phy_cmd_col,
    output wire        phy_cmd_ap,
    output wire [ 7:0] phy_cmd_mra,
    output wire [ 7:0] phy_cmd_mrop,

    // ------------------------------------------------------------------------
    // Write buffer read and PHY write data
    // ------------------------------------------------------------------------
    output wire         wb_rd_valid,
    output wire [  1:0] wb_rd_port,
    output wire [  6:0] wb_rd_bslot,
    input  wire [255:0] wb_rd_data,
    input  wire [ 31:0] wb_rd_strb,
    output reg          phy_wr_valid,
    output reg  [127:0] phy_wr_data,
    output reg  [ 15:0] phy_wr_mask,

    // ------------------------------------------------------------------------
    // PHY read data and read buffer write
    // ------------------------------------------------------------------------
    input  wire         phy_rd_valid,
    input  wire [127:0] phy_rd_data,
    output reg          rb_wr_valid,
    output reg  [  1:0] rb_wr_port,
    output reg  [  6:0] rb_wr_bslot,
    output reg  [255:0] rb_wr_data,
    output reg          rb_wr_err,

    // ------------------------------------------------------------------------
    // Mode-register read result
    // ------------------------------------------------------------------------
    output reg       mrr_valid,
    output reg [1:0] mrr_mreq,
    output reg [7:0] mrr_data,
    output reg       mrr_err,

    // ------------------------------------------------------------------------
    // Status
    // ------------------------------------------------------------------------
    output wire pif_rd_block,
    output wire pif_idle,
    output reg  ev_oos,
    output wire st_oos,
    output reg  oos_train_req,
    input  wire oos_train_done
);

  `include "mdc_defs.vh"
  `include "mdc_tset.vh"
  `include "mdc_regmap.vh"

  localparam MREQ_ID_W = 2;
  localparam STAMP_W = 8;
  localparam WINDOW_W = 8;
  localparam PHY_LAT_W = 8;
  localparam LAUNCH_CNT_W = $clog2(LAUNCH_DEPTH + 1);

  // Cycles from the PHY pins to the capture logic
  localparam [STAMP_W-1:0] INPUT_LAT = 1;
  localparam CAPTURE_CNT_W = $clog2(CAPTURE_DEPTH + 1);

  // Write-buffer request leads beat 0 by the buffer latency plus the output flop
  localparam [TS_WDLY_W-1:0] LAUNCH_LEAD = MDC_WB_RD_LAT + 1;
  localparam LAUNCH_LINE = (1 << TS_WDLY_W) - MDC_WB_RD_LAT - 2;

  // Read admission looks at the count of the cycle before and stops three
  // entries short of full, so that the reads in the slot and in the pick of
  // that cycle still find room.
  localparam [CAPTURE_CNT_W-1:0] CAPTURE_HIGH = CAPTURE_DEPTH - 3;

  // Launch entry fields
  localparam LQ_BSLOT_LSB = 0;
  localparam LQ_PORT_LSB = LQ_BSLOT_LSB + MDC_SLOT_W;
  localparam LQ_W = LQ_PORT_LSB + MDC_PORT_W;

  // Capture entry fields
  localparam CQ_OPEN_LSB = 0;
  localparam CQ_CLOSE_LSB = CQ_OPEN_LSB + STAMP_W;
  localparam CQ_BSLOT_LSB = CQ_CLOSE_LSB + STAMP_W;
  localparam CQ_PORT_LSB = CQ_BSLOT_LSB + MDC_SLOT_W;
  localparam CQ_MREQ_LSB = CQ_PORT_LSB + MDC_PORT_W;
  localparam CQ_DEST = CQ_MREQ_LSB + MREQ_ID_W;
  localparam CQ_W = CQ_DEST + 1;

  // ==========================================================================
  // Active set fields
  // ==========================================================================
  wire [TS_WDLY_W-1:0] cfg_wdly = tset_active[TS_WDLY_LSB+:TS_WDLY_W];
  wire [TS_RDLY_W-1:0] cfg_rdly = tset_active[TS_RDLY_LSB+:TS_RDLY_W];
  wire [TS_RWIN_W-1:0] cfg_rwin = tset_active[TS_RWIN_LSB+:TS_RWIN_W];
  wire [PHY_LAT_W-1:0] cfg_max_lat = cfg_phy[PHY_MAX_LAT_LSB+:PHY_LAT_W];
  wire cfg_auto_retrain = cfg_phy[PHY_AUTO_RETRAIN];

  // ==========================================================================
  // Command port
  // ==========================================================================
  // The slot register sits in the scheduler, which picks only maintenance
  // commands before initialization has finished.
  assign phy_cmd_valid = slot_valid;
  assign phy_cmd_op    = slot_op;
  assign phy_cmd_bank  = slot_bank;
  assign phy_cmd_row   = slot_row;
  assign phy_cmd_col   = slot_col;
  assign phy_cmd_ap    = slot_ap;
  assign phy_cmd_mra   = slot_mra;
  assign phy_cmd_mrop  = slot_mrop;

  wire slot_write = slot_valid && ((slot_op == MDC_OP_WR) || (slot_op == MDC_OP_MWR));
  wire slot_read = slot_valid && ((slot_op == MDC_OP_RD) || (slot_op == MDC_OP_MRR));
  wire slot_mrr = (slot_op == MDC_OP_MRR);

  // ==========================================================================
  // Cycle stamp
  // ==========================================================================
  reg [STAMP_W-1:0] pif_now_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pif_now_q <= {STAMP_W{1'b0}};
    end else begin
      pif_now_q <= pif_now_q + 1'b1;
    end
  end

  // ==========================================================================
  // Write launch
  // ==========================================================================
  wire [LQ_W-1:0] launch_head;
  wire launch_empty;
  wire launch_full;
  wire [LAUNCH_CNT_W-1:0] launch_count;

  wire [LQ_W-1:0] launch_entry = {slot_port, slot_bslot};

  // Launch timing line
  // A write marks the cycle of its buffer read in a shift line, so the read
  // request leaves from a flop. Launches keep write order because the delay
  // is the same for every write of a set.
  reg [LAUNCH_LINE-1:0] launch_line_q;
  wire [TS_WDLY_W-1:0]   launch_tap = (cfg_wdly > LAUNCH_LEAD) ? cfg_wdly - LAUNCH_LEAD - 1'b1
      : {TS_WDLY_W{1'b0}};
  wire [LAUNCH_LINE-1:0] launch_mark = slot_write ? ({{(LAUNCH_LINE - 1) {1'b0}}, 1'b1} << launch_tap)
      : {LAUNCH_LINE{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_line_q <= {LAUNCH_LINE{1'b0}};
    end else begin
      launch_line_q <= (launch_line_q >> 1) | launch_mark;
    end
  end

  wire launch_fire = launch_line_q[0];

  mdc_sync_fifo #(
      .DEPTH(LAUNCH_DEPTH),
      .WIDTH(LQ_W)
  ) u_launch_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (slot_write),
      .push_data(launch_entry),
      .pop      (launch_fire),
      .head_data(launch_head),
      .empty    (launch_empty),
      .full     (launch_full),
      .count    (launch_count)
  );

  assign wb_rd_valid = launch_fire;
  assign wb_rd_port  = launch_head[LQ_PORT_LSB+:MDC_PORT_W];
  assign wb_rd_bslot = launch_head[LQ_BSLOT_LSB+:MDC_SLOT_W];

  // Buffer read pipeline
  reg launch_req_d1;
  reg launch_req_d2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_req_d1 <= 1'b0;
      launch_req_d2 <= 1'b0;
    end else begin
      launch_req_d1 <= launch_fire;
      launch_req_d2 <= launch_req_d1;
    end
  end

  // Beat output
  reg                      launch_beat1_pend_q;
  reg [MDC_PHY_DATA_W-1:0] launch_beat1_data_q;
  reg [MDC_PHY_MASK_W-1:0] launch_beat1_mask_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_wr_valid        <= 1'b0;
      launch_beat1_pend_q <= 1'b0;
    end else begin
      phy_wr_valid        <= launch_req_d2 || launch_beat1_pend_q;
      launch_beat1_pend_q <= launch_req_d2;
    end
  end

  always @(posedge clk) begin
    if (launch_req_d2) begin
      phy_wr_data         <= wb_rd_data[0+:MDC_PHY_DATA_W];
      phy_wr_mask         <= ~wb_rd_strb[0+:MDC_PHY_MASK_W];
      launch_beat1_data_q <= wb_rd_data[MDC_PHY_DATA_W+:MDC_PHY_DATA_W];
      launch_beat1_mask_q <= ~wb_rd_strb[MDC_PHY_MASK_W+:MDC_PHY_MASK_W];
    end else if (launch_beat1_pend_q) begin
      phy_wr_data <= launch_beat1_data_q;
      phy_wr_mask <= launch_beat1_mask_q;
    end
  end

  // ==========================================================================
  // Read input register
  // ==========================================================================
  // Read data before initialization has finished is dropped at the pins
  reg                      phy_rd_valid_q;
  reg [MDC_PHY_DATA_W-1:0] phy_rd_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_rd_valid_q <= 1'b0;
    end else begin
      phy_rd_valid_q <= phy_rd_valid && init_done;
    end
  end

  always @(posedge clk) begin
    if (phy_rd_valid) begin
      phy_rd_data_q <= phy_rd_data;
    end
  end

  // ==========================================================================
  // Read capture queue
  // ==========================================================================
  wire [CQ_W-1:0] capture_head;
  wire capture_empty;
  wire capture_full;
  wire [CAPTURE_CNT_W-1:0] capture_count;
  wire capture_pop;

  wire [STAMP_W-1:0] capture_open = pif_now_q + {{(STAMP_W - TS_RDLY_W) {1'b0}}, cfg_rdly}
      + INPUT_LAT;
  wire [STAMP_W-1:0] capture_close = capture_open + {{(STAMP_W - TS_RWIN_W) {1'b0}}, cfg_rwin};
  wire [CQ_W-1:0] capture_entry = {
    slot_mrr, slot_mreq, slot_port, slot_bslot, capture_close, capture_open
  };

  mdc_sync_fifo #(
      .DEPTH(CAPTURE_DEPTH),
      .WIDTH(CQ_W)
  ) u_capture_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (slot_read),
      .push_data(capture_entry),
      .pop      (capture_pop),
      .head_data(capture_head),
      .empty    (capture_empty),
      .full     (capture_full),
      .count    (capture_count)
  );

  wire [STAMP_W-1:0] head_open = capture_head[CQ_OPEN_LSB+:STAMP_W];
  wire [STAMP_W-1:0] head_close = capture_head[CQ_CLOSE_LSB+:STAMP_W];
  wire [MDC_SLOT_W-1:0] head_bslot = capture_head[CQ_BSLOT_LSB+:MDC_SLOT_W];
  wire [MDC_PORT_W-1:0] head_port = capture_head[CQ_PORT_LSB+:MDC_PORT_W];
  wire [MREQ_ID_W-1:0] head_mreq = capture_head[CQ_MREQ_LSB+:MREQ_ID_W];
  wire head_maint = capture_head[CQ_DEST];

  // ==========================================================================
  // Window check
  // ==========================================================================
  reg oos_q;
  reg capture_burst_q;
  reg [MDC_PHY_DATA_W-1:0] capture_beat0_q;

  // Stamps are compared by signed difference, which holds because a head is
  // never more than RDLY plus RWIN cycles from its window.
  wire [STAMP_W-1:0] since_open = pif_now_q - head_open;
  wire [STAMP_W-1:0] since_close = pif_now_q - head_close;
  wire before_open = since_open[STAMP_W-1];
  wire after_close = !since_close[STAMP_W-1] && (since_close != {STAMP_W{1'b0}});
  wire at_close = (since_close == {STAMP_W{1'b0}});

  wire head_in_window = !before_open && !after_close;
  wire capture_normal = !oos_q;

  wire read_beat = phy_rd_valid_q;

  wire beat1_done = capture_normal && capture_burst_q && read_beat;
  wire beat1_missing = capture_normal && capture_burst_q && !read_beat;
  wire beat0_take = capture_normal && !capture_burst_q && read_beat && !capture_empty
      && head_in_window;
  wire beat0_stray = capture_normal && !capture_burst_q && read_beat
      && (capture_empty || !head_in_window);
  wire beat0_missing = capture_normal && !capture_burst_q && !read_beat && !capture_empty
      && (at_close || after_close);

  wire window_error = beat1_missing || beat0_stray || beat0_missing;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_burst_q <= 1'b0;
    end else begin
      capture_burst_q <= beat0_take;
    end
  end

  always @(posedge clk) begin
    if (beat0_take) begin
      capture_beat0_q <= phy_rd_data_q;
    end
  end

  // ==========================================================================
  // Out-of-step recovery
  // ==========================================================================
  reg [WINDOW_W-1:0] window_left_q;
  reg [PHY_LAT_W-1:0] quiet_left_q;

  wire capture_drain = oos_q && !capture_empty;
  assign capture_pop = beat1_done || capture_drain;

  // Time to the end of the last window pushed
  wire [WINDOW_W-1:0] window_span = {{(WINDOW_W - TS_RDLY_W) {1'b0}}, cfg_rdly}
      + {{(WINDOW_W - TS_RWIN_W) {1'b0}}, cfg_rwin} + INPUT_LAT[WINDOW_W-1:0];
  wire [WINDOW_W-1:0] window_dec = (window_left_q == {WINDOW_W{1'b0}}) ? window_left_q
      : window_left_q - 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_left_q <= {WINDOW_W{1'b0}};
    end else if (slot_read && (window_span > window_dec)) begin
      window_left_q <= window_span;
    end else begin
      window_left_q <= window_dec;
    end
  end

  // Quiet time after the last window and the last data
  wire quiet_reload = read_beat || (window_left_q != {WINDOW_W{1'b0}});
  wire [PHY_LAT_W-1:0] quiet_next = quiet_reload ? cfg_max_lat
      : (quiet_left_q == {PHY_LAT_W{1'b0}}) ? quiet_left_q : quiet_left_q - 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_left_q <= {PHY_LAT_W{1'b0}};
    end else begin
      quiet_left_q <= quiet_next;
    end
  end

  // Recovery ends once the quiet time has run out and the last captured read
  // is being answered.
  wire capture_last = (capture_count <= {{(CAPTURE_CNT_W - 1) {1'b0}}, 1'b1});
  wire oos_done = oos_q && capture_last && !slot_read && (quiet_next == {PHY_LAT_W{1'b0}});

  // Retraining request, held until the retraining has finished
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oos_train_req <= 1'b0;
    end else if (oos_done && cfg_auto_retrain) begin
      oos_train_req <= 1'b1;
    end else if (oos_train_done) begin
      oos_train_req <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oos_q  <= 1'b0;
      ev_oos <= 1'b0;
    end else begin
      ev_oos <= window_error;
      if (window_error) begin
        oos_q <= 1'b1;
      end else if (oos_done) begin
        oos_q <= 1'b0;
      end
    end
  end

  assign st_oos = oos_q;

  // ==========================================================================
  // Read results
  // ==========================================================================
  wire result_port = capture_pop && !head_maint;
  wire result_maint = capture_pop && head_maint;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_wr_valid <= 1'b0;
      rb_wr_port  <= {MDC_PORT_W{1'b0}};
      rb_wr_bslot <= {MDC_SLOT_W{1'b0}};
      rb_wr_err   <= 1'b0;
      mrr_valid   <= 1'b0;
      mrr_mreq    <= {MREQ_ID_W{1'b0}};
      mrr_data    <= {MDC_MROP_W{1'b0}};
      mrr_err     <= 1'b0;
    end else begin
      rb_wr_valid <= result_port;
      mrr_valid   <= result_maint;
      if (result_port) begin
        rb_wr_port  <= head_port;
        rb_wr_bslot <= head_bslot;
        rb_wr_err   <= capture_drain;
      end
      if (result_maint) begin
        mrr_mreq <= head_mreq;
        mrr_data <= capture_drain ? {MDC_MROP_W{1'b0}} : capture_beat0_q[0+:MDC_MROP_W];
        mrr_err  <= capture_drain;
      end
    end
  end

  always @(posedge clk) begin
    if (result_port) begin
      rb_wr_data <= capture_drain ? {MDC_CHUNK_W{1'b0}} : {phy_rd_data_q, capture_beat0_q};
    end
  end

  // ==========================================================================
  // Read admission
  // ==========================================================================
  // Consecutive reads are kept more than RWIN cycles apart, so that no two
  // windows overlap and a dropped burst cannot be taken for the next one.
  reg [TS_RWIN_W-1:0] read_gap_q;
  reg pif_rwin_on_q;
  reg pif_gap_busy_q;

  // The set changes only at a swap, after the drain, when no read is in the
  // slot, so the registered RWIN flag is never stale for a read.
  wire read_gap_load = slot_read && pif_rwin_on_q;
  wire [TS_RWIN_W-1:0] read_gap_next = read_gap_load ? cfg_rwin - 1'b1
      : (read_gap_q != {TS_RWIN_W{1'b0}}) ? read_gap_q - 1'b1 : read_gap_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_gap_q     <= {TS_RWIN_W{1'b0}};
      pif_rwin_on_q  <= 1'b0;
      pif_gap_busy_q <= 1'b0;
    end else begin
      read_gap_q     <= read_gap_next;
      pif_rwin_on_q  <= (cfg_rwin != {TS_RWIN_W{1'b0}});
      pif_gap_busy_q <= (read_gap_next != {TS_RWIN_W{1'b0}});
    end
  end

  wire read_gap_block = read_gap_load || pif_gap_busy_q;

  reg  pif_capture_high_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pif_capture_high_q <= 1'b0;
    end else begin
      pif_capture_high_q <= (capture_count >= CAPTURE_HIGH);
    end
  end

  assign pif_rd_block = oos_q || oos_train_req || read_gap_block || pif_capture_high_q;

  // Occupancy flags are for the bound checker only
  wire pif_unused = ^{launch_full, launch_count, capture_full, tset_active, slot_maint};

  // ==========================================================================
  // Idle
  // ==========================================================================
  assign pif_idle = !slot_valid && launch_empty && !launch_req_d1 && !launch_req_d2
      && !launch_beat1_pend_q && !phy_wr_valid && !phy_rd_valid_q && capture_empty
      && !capture_burst_q && !oos_q
      && !rb_wr_valid && !mrr_valid;

endmodule
