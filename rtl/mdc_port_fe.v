// ============================================================================
// mdc_port_fe.v : AXI4 port front end
// ============================================================================

module mdc_port_fe #(
    parameter PORT   = 0,
    parameter NUM_CH = 2,
    parameter DATA_W = 128
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // AXI4 slave
    // ------------------------------------------------------------------------
    input  wire [         5:0] s_awid,
    input  wire [        31:0] s_awaddr,
    input  wire [         7:0] s_awlen,
    input  wire [         2:0] s_awsize,
    input  wire [         1:0] s_awburst,
    input  wire                s_awvalid,
    output wire                s_awready,
    input  wire [  DATA_W-1:0] s_wdata,
    input  wire [DATA_W/8-1:0] s_wstrb,
    // Write bursts are tracked by their length, so WLAST is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                s_wlast,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                s_wvalid,
    output wire                s_wready,
    output wire [         5:0] s_bid,
    output wire [         1:0] s_bresp,
    output wire                s_bvalid,
    input  wire                s_bready,
    input  wire [         5:0] s_arid,
    input  wire [        31:0] s_araddr,
    input  wire [         7:0] s_arlen,
    input  wire [         2:0] s_arsize,
    input  wire [         1:0] s_arburst,
    input  wire                s_arvalid,
    output wire                s_arready,
    output wire [         5:0] s_rid,
    output wire [  DATA_W-1:0] s_rdata,
    output wire [         1:0] s_rresp,
    output wire                s_rlast,
    output wire                s_rvalid,
    input  wire                s_rready,

    // ------------------------------------------------------------------------
    // Address map registers
    // ------------------------------------------------------------------------
    input wire [31:0] cfg_amap0,
    input wire [31:0] cfg_amap1,
    input wire [31:0] cfg_amap_xor01,
    input wire [31:0] cfg_amap_xor23,

    // ------------------------------------------------------------------------
    // Chunks to the hazard trackers
    // ------------------------------------------------------------------------
    output wire [   NUM_CH-1:0] fe_rd_valid,
    input  wire [   NUM_CH-1:0] fe_rd_ready,
    output wire [ NUM_CH*7-1:0] fe_rd_bslot,
    output wire [ NUM_CH*4-1:0] fe_rd_bank,
    output wire [NUM_CH*16-1:0] fe_rd_row,
    output wire [ NUM_CH*6-1:0] fe_rd_col,
    output wire [   NUM_CH-1:0] fe_wr_valid,
    input  wire [   NUM_CH-1:0] fe_wr_ready,
    output wire [ NUM_CH*7-1:0] fe_wr_bslot,
    output wire [ NUM_CH*4-1:0] fe_wr_bank,
    output wire [NUM_CH*16-1:0] fe_wr_row,
    output wire [ NUM_CH*6-1:0] fe_wr_col,
    output wire [   NUM_CH-1:0] fe_wr_masked,

    // ------------------------------------------------------------------------
    // Write-buffer read and read-buffer write
    // ------------------------------------------------------------------------
    input  wire [    NUM_CH-1:0] wb_rd_valid,
    input  wire [  NUM_CH*7-1:0] wb_rd_bslot,
    output wire [NUM_CH*256-1:0] wb_rd_data,
    output wire [ NUM_CH*32-1:0] wb_rd_strb,
    input  wire [    NUM_CH-1:0] rb_wr_valid,
    input  wire [  NUM_CH*7-1:0] rb_wr_bslot,
    input  wire [NUM_CH*256-1:0] rb_wr_data,
    input  wire [    NUM_CH-1:0] rb_wr_err,

    // ------------------------------------------------------------------------
    // Events
    // ------------------------------------------------------------------------
    output reg ev_decerr,
    output reg ev_slverr,

    // ------------------------------------------------------------------------
    // Pending work for the power-state managers
    // ------------------------------------------------------------------------
    output reg  [NUM_CH-1:0] fe_chunk_pend,
    output reg               fe_rd_unsplit
);

  `include "mdc_defs.vh"

  // ------------------------------------------------------------------------
  // Port sizes
  // ------------------------------------------------------------------------
  localparam BUS_BYTES = DATA_W / 8;
  localparam SIZE_MAX = $clog2(BUS_BYTES);
  localparam integer RD_TXNS = {24'd0, MDC_PORT_RD_TXNS[PORT*8+:8]};
  localparam integer WR_TXNS = {24'd0, MDC_PORT_WR_TXNS[PORT*8+:8]};
  localparam integer RD_SLOTS = {24'd0, MDC_PORT_RD_SLOTS[PORT*8+:8]};
  localparam integer WR_SLOTS = {24'd0, MDC_PORT_WR_SLOTS[PORT*8+:8]};
  localparam RD_TXN_W = $clog2(RD_TXNS);
  localparam WR_TXN_W = $clog2(WR_TXNS);
  localparam RD_SLOT_W = $clog2(RD_SLOTS);
  localparam WR_SLOT_W = $clog2(WR_SLOTS);
  localparam CH_IW = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam CMD_W = 32 + 8 + 3 + 2;
  localparam RD_OFFER_W = 7 + 4 + 16 + 6;
  localparam RD_CMD_CNT_W = $clog2(RD_TXNS + 1);
  localparam WR_CMD_CNT_W = $clog2(WR_TXNS + 1);

  // A read chunk holds a read-buffer slot from the splitter on, so the offer
  // queue and the tracker's 16 waiting reads together cover a 48-chunk read
  // buffer. The splitter then stalls on a full read buffer alone, and a
  // channel that is behind does not starve the other of this port's chunks.
  localparam RD_OFFER_DEPTH = (RD_SLOTS >= 48) ? 32 : 4;
  localparam RD_OFFER_PTR_W = $clog2(RD_OFFER_DEPTH);
  localparam RD_OFFER_CNT_W = $clog2(RD_OFFER_DEPTH + 1);
  localparam [RD_OFFER_CNT_W-1:0] RD_OFFER_FULL = RD_OFFER_DEPTH[RD_OFFER_CNT_W-1:0];

  // ------------------------------------------------------------------------
  // Ports open one cycle after reset
  // ------------------------------------------------------------------------
  reg ports_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ports_open <= 1'b0;
    end else begin
      ports_open <= 1'b1;
    end
  end

  // ========================================================================
  // Read request path
  // ========================================================================
  wire                      txn_avail;
  wire [      RD_TXN_W-1:0] txn_cand;
  wire                      ar_cmd_valid;
  wire                      ar_cmd_ready;
  wire [RD_TXN_W+CMD_W-1:0] ar_cmd;
  wire                      ar_take;

  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  RD_CMD_CNT_W-1:0] ar_cmd_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // The command queue has an entry for every transaction slot, and a slot
  // outlives the split of its transaction, so the queue is never full while
  // a slot is free
  assign s_arready = ports_open & txn_avail;
  assign ar_take   = s_arvalid & s_arready;

  mdc_port_fifo #(
      .WIDTH (RD_TXN_W + CMD_W),
      .DEPTH (RD_TXNS),
      .ADDR_W(RD_TXN_W),
      .CNT_W (RD_CMD_CNT_W)
  ) u_ar_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (ar_take),
      .push_data ({txn_cand, s_araddr, s_arlen, s_arsize, s_arburst}),
      .pop       (ar_cmd_ready),
      .head_valid(ar_cmd_valid),
      .head_data (ar_cmd),
      .count     (ar_cmd_count)
  );

  wire                rc_valid;
  wire                rc_ready;
  wire [RD_TXN_W-1:0] rc_txn;
  wire                rc_first;
  wire                rc_last;
  wire                rc_illegal;
  wire                rc_decerr;
  wire [   CH_IW-1:0] rc_ch;
  wire [         3:0] rc_bank;
  wire [        15:0] rc_row;
  wire [         5:0] rc_col;

  // The read side walks beats in the return unit, so these go unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         4:0] rc_offset;
  wire [         8:0] rc_beats;
  wire [         2:0] rc_size;
  wire                rc_fixed;
  wire [         4:0] rc_wrap_mask;
  /* verilator lint_on UNUSEDSIGNAL */

  mdc_port_split #(
      .NUM_CH  (NUM_CH),
      .CH_IW   (CH_IW),
      .TXN_W   (RD_TXN_W),
      .SIZE_MAX(SIZE_MAX)
  ) u_rd_split (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_amap0      (cfg_amap0),
      .cfg_amap1      (cfg_amap1),
      .cfg_amap_xor01 (cfg_amap_xor01),
      .cfg_amap_xor23 (cfg_amap_xor23),
      .cmd_valid      (ar_cmd_valid),
      .cmd_ready      (ar_cmd_ready),
      .cmd_txn        (ar_cmd[CMD_W+:RD_TXN_W]),
      .cmd_addr       (ar_cmd[13+:32]),
      .cmd_len        (ar_cmd[5+:8]),
      .cmd_size       (ar_cmd[2+:3]),
      .cmd_burst      (ar_cmd[0+:2]),
      .chunk_valid    (rc_valid),
      .chunk_ready    (rc_ready),
      .chunk_txn      (rc_txn),
      .chunk_first    (rc_first),
      .chunk_last     (rc_last),
      .chunk_illegal  (rc_illegal),
      .chunk_decerr   (rc_decerr),
      .chunk_ch       (rc_ch),
      .chunk_bank     (rc_bank),
      .chunk_row      (rc_row),
      .chunk_col      (rc_col),
      .chunk_offset   (rc_offset),
      .chunk_beats    (rc_beats),
      .chunk_size     (rc_size),
      .chunk_fixed    (rc_fixed),
      .chunk_wrap_mask(rc_wrap_mask)
  );

  // ------------------------------------------------------------------------
  // Read slot allocation and offer queues
  // ------------------------------------------------------------------------
  wire [               NUM_CH-1:0] rd_slot_avail;
  wire [             NUM_CH*7-1:0] rd_slot_cand;
  wire [               NUM_CH-1:0] rd_offer_space;
  wire [NUM_CH*RD_OFFER_CNT_W-1:0] rd_offer_count;
  wire                             rc_take;

  assign rc_ready = rc_illegal | (rd_slot_avail[rc_ch] & (rc_decerr | rd_offer_space[rc_ch]));
  assign rc_take  = rc_valid & rc_ready;

  genvar c;
  generate
    for (c = 0; c < NUM_CH; c = c + 1) begin : g_rd_offer
      wire [RD_OFFER_W-1:0] head;

      mdc_port_fifo #(
          .WIDTH (RD_OFFER_W),
          .DEPTH (RD_OFFER_DEPTH),
          .ADDR_W(RD_OFFER_PTR_W),
          .CNT_W (RD_OFFER_CNT_W)
      ) u_offer (
          .clk       (clk),
          .rst_n     (rst_n),
          .push      (rc_take & ~rc_illegal & ~rc_decerr & (rc_ch == c)),
          .push_data ({rd_slot_cand[c*7+:7], rc_bank, rc_row, rc_col}),
          .pop       (fe_rd_ready[c]),
          .head_valid(fe_rd_valid[c]),
          .head_data (head),
          .count     (rd_offer_count[c*RD_OFFER_CNT_W+:RD_OFFER_CNT_W])
      );

      assign rd_offer_space[c] = (rd_offer_count[c*RD_OFFER_CNT_W+:RD_OFFER_CNT_W] != RD_OFFER_FULL);
      assign {fe_rd_bslot[c*7 +: 7], fe_rd_bank[c*4 +: 4], fe_rd_row[c*16 +: 16],
                    fe_rd_col[c*6 +: 6]} = head;
    end
  endgenerate

  // ------------------------------------------------------------------------
  // Read return
  // ------------------------------------------------------------------------
  mdc_rd_return #(
      .NUM_CH (NUM_CH),
      .CH_IW  (CH_IW),
      .DATA_W (DATA_W),
      .TXNS   (RD_TXNS),
      .TXN_W  (RD_TXN_W),
      .SLOTS  (RD_SLOTS),
      .SLOT_IW(RD_SLOT_W)
  ) u_rd_return (
      .clk          (clk),
      .rst_n        (rst_n),
      .txn_avail    (txn_avail),
      .txn_cand     (txn_cand),
      .ins_valid    (ar_take),
      .ins_id       (s_arid),
      .ins_addr_lo  (s_araddr[4:0]),
      .ins_len      (s_arlen),
      .ins_size     (s_arsize),
      .ins_burst    (s_arburst),
      .slot_avail   (rd_slot_avail),
      .slot_cand    (rd_slot_cand),
      .alloc_valid  (rc_take),
      .alloc_txn    (rc_txn),
      .alloc_first  (rc_first),
      .alloc_last   (rc_last),
      .alloc_illegal(rc_illegal),
      .alloc_decerr (rc_decerr),
      .alloc_ch     (rc_ch),
      .rb_wr_valid  (rb_wr_valid),
      .rb_wr_bslot  (rb_wr_bslot),
      .rb_wr_data   (rb_wr_data),
      .rb_wr_err    (rb_wr_err),
      .s_rid        (s_rid),
      .s_rdata      (s_rdata),
      .s_rresp      (s_rresp),
      .s_rlast      (s_rlast),
      .s_rvalid     (s_rvalid),
      .s_rready     (s_rready)
  );

  // ========================================================================
  // Write request path
  // ========================================================================
  wire                      wr_ring_ready;
  wire [      WR_TXN_W-1:0] wr_ring_txn;
  wire                      aw_cmd_valid;
  wire                      aw_cmd_ready;
  wire [WR_TXN_W+CMD_W-1:0] aw_cmd;
  wire                      aw_take;

  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  WR_CMD_CNT_W-1:0] aw_cmd_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Sized like the read command queue, one entry per write slot
  assign s_awready = ports_open & wr_ring_ready;
  assign aw_take   = s_awvalid & s_awready;

  mdc_port_fifo #(
      .WIDTH (WR_TXN_W + CMD_W),
      .DEPTH (WR_TXNS),
      .ADDR_W(WR_TXN_W),
      .CNT_W (WR_CMD_CNT_W)
  ) u_aw_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (aw_take),
      .push_data ({wr_ring_txn, s_awaddr, s_awlen, s_awsize, s_awburst}),
      .pop       (aw_cmd_ready),
      .head_valid(aw_cmd_valid),
      .head_data (aw_cmd),
      .count     (aw_cmd_count)
  );

  wire                wc_valid;
  wire                wc_ready;
  wire [WR_TXN_W-1:0] wc_txn;
  wire                wc_last;
  wire                wc_illegal;
  wire                wc_decerr;
  wire [   CH_IW-1:0] wc_ch;
  wire [         3:0] wc_bank;
  wire [        15:0] wc_row;
  wire [         5:0] wc_col;
  wire [         4:0] wc_offset;
  wire [         8:0] wc_beats;
  wire [         2:0] wc_size;
  wire                wc_fixed;
  wire [         4:0] wc_wrap_mask;

  // Write chunks are counted per transaction, so the first flag is unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire                wc_first;
  /* verilator lint_on UNUSEDSIGNAL */

  mdc_port_split #(
      .NUM_CH  (NUM_CH),
      .CH_IW   (CH_IW),
      .TXN_W   (WR_TXN_W),
      .SIZE_MAX(SIZE_MAX)
  ) u_wr_split (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_amap0      (cfg_amap0),
      .cfg_amap1      (cfg_amap1),
      .cfg_amap_xor01 (cfg_amap_xor01),
      .cfg_amap_xor23 (cfg_amap_xor23),
      .cmd_valid      (aw_cmd_valid),
      .cmd_ready      (aw_cmd_ready),
      .cmd_txn        (aw_cmd[CMD_W+:WR_TXN_W]),
      .cmd_addr       (aw_cmd[13+:32]),
      .cmd_len        (aw_cmd[5+:8]),
      .cmd_size       (aw_cmd[2+:3]),
      .cmd_burst      (aw_cmd[0+:2]),
      .chunk_valid    (wc_valid),
      .chunk_ready    (wc_ready),
      .chunk_txn      (wc_txn),
      .chunk_first    (wc_first),
      .chunk_last     (wc_last),
      .chunk_illegal  (wc_illegal),
      .chunk_decerr   (wc_decerr),
      .chunk_ch       (wc_ch),
      .chunk_bank     (wc_bank),
      .chunk_row      (wc_row),
      .chunk_col      (wc_col),
      .chunk_offset   (wc_offset),
      .chunk_beats    (wc_beats),
      .chunk_size     (wc_size),
      .chunk_fixed    (wc_fixed),
      .chunk_wrap_mask(wc_wrap_mask)
  );

  // ------------------------------------------------------------------------
  // Beat assembly and write buffers
  // ------------------------------------------------------------------------
  wire [NUM_CH*WR_TXN_W-1:0] entered_txn;
  wire                       wc_take = wc_valid & wc_ready;

  mdc_port_wbuf #(
      .NUM_CH     (NUM_CH),
      .CH_IW      (CH_IW),
      .DATA_W     (DATA_W),
      .TXN_W      (WR_TXN_W),
      .SLOTS      (WR_SLOTS),
      .SLOT_IW    (WR_SLOT_W),
      .OFFER_DEPTH(4)
  ) u_wbuf (
      .clk           (clk),
      .rst_n         (rst_n),
      .ports_open    (ports_open),
      .desc_valid    (wc_valid),
      .desc_ready    (wc_ready),
      .desc_txn      (wc_txn),
      .desc_drop     (wc_illegal | wc_decerr),
      .desc_ch       (wc_ch),
      .desc_bank     (wc_bank),
      .desc_row      (wc_row),
      .desc_col      (wc_col),
      .desc_offset   (wc_offset),
      .desc_beats    (wc_beats),
      .desc_size     (wc_size),
      .desc_fixed    (wc_fixed),
      .desc_wrap_mask(wc_wrap_mask),
      .s_wdata       (s_wdata),
      .s_wstrb       (s_wstrb),
      .s_wvalid      (s_wvalid),
      .s_wready      (s_wready),
      .fe_wr_valid   (fe_wr_valid),
      .fe_wr_ready   (fe_wr_ready),
      .fe_wr_bslot   (fe_wr_bslot),
      .fe_wr_bank    (fe_wr_bank),
      .fe_wr_row     (fe_wr_row),
      .fe_wr_col     (fe_wr_col),
      .fe_wr_masked  (fe_wr_masked),
      .entered_txn   (entered_txn),
      .wb_rd_valid   (wb_rd_valid),
      .wb_rd_bslot   (wb_rd_bslot),
      .wb_rd_data    (wb_rd_data),
      .wb_rd_strb    (wb_rd_strb)
  );

  // ------------------------------------------------------------------------
  // Write response
  // ------------------------------------------------------------------------
  mdc_port_bresp #(
      .NUM_CH(NUM_CH),
      .TXNS  (WR_TXNS),
      .TXN_W (WR_TXN_W)
  ) u_bresp (
      .clk          (clk),
      .rst_n        (rst_n),
      .ins_ready    (wr_ring_ready),
      .ins_valid    (aw_take),
      .ins_id       (s_awid),
      .ins_txn      (wr_ring_txn),
      .chunk_done   (wc_take),
      .chunk_txn    (wc_txn),
      .chunk_normal (~wc_illegal & ~wc_decerr),
      .chunk_decerr (wc_decerr & ~wc_illegal),
      .chunk_illegal(wc_illegal),
      .chunk_last   (wc_last),
      .entered      (fe_wr_valid & fe_wr_ready),
      .entered_txn  (entered_txn),
      .s_bid        (s_bid),
      .s_bresp      (s_bresp),
      .s_bvalid     (s_bvalid),
      .s_bready     (s_bready)
  );

  // ------------------------------------------------------------------------
  // Pending work
  // ------------------------------------------------------------------------
  // A chunk waits for its channel from its first cycle at the splitter output
  // until the hazard tracker takes it. The completed-write register is the
  // one cycle between the last beat and the write offer queue. Both terms
  // leave the port from flops, one cycle after the state they describe.
  localparam UNSPLIT_W = 4;

  reg  [   NUM_CH-1:0] wr_done_q;
  reg  [UNSPLIT_W-1:0] rd_unsplit_q;
  wire [   NUM_CH-1:0] chunk_pend_d;
  wire                 rd_unsplit_d;
  wire                 rc_last_take = rc_take & rc_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_unsplit_q <= {UNSPLIT_W{1'b0}};
    end else begin
      if (ar_take & ~rc_last_take) rd_unsplit_q <= rd_unsplit_q + 1'b1;
      else if (~ar_take & rc_last_take) rd_unsplit_q <= rd_unsplit_q - 1'b1;
    end
  end

  generate
    for (c = 0; c < NUM_CH; c = c + 1) begin : g_pend
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) wr_done_q[c] <= 1'b0;
        else wr_done_q[c] <= wc_take & ~wc_illegal & ~wc_decerr & (wc_ch == c);
      end

      assign chunk_pend_d[c] = fe_rd_valid[c] | fe_wr_valid[c] | wr_done_q[c] |
          (rc_valid & ~rc_illegal & ~rc_decerr & (rc_ch == c)) |
          (wc_valid & ~wc_illegal & ~wc_decerr & (wc_ch == c));
    end
  endgenerate

  // A read is split once the splitter presents its last chunk
  assign rd_unsplit_d = (rd_unsplit_q > {{(UNSPLIT_W - 1) {1'b0}}, 1'b1}) |
      ((rd_unsplit_q != {UNSPLIT_W{1'b0}}) & ~(rc_valid & rc_last));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_chunk_pend <= {NUM_CH{1'b0}};
      fe_rd_unsplit <= 1'b0;
    end else begin
      fe_chunk_pend <= chunk_pend_d;
      fe_rd_unsplit <= rd_unsplit_d;
    end
  end

  // ------------------------------------------------------------------------
  // Error events, one per B or R beat sent with the response
  // ------------------------------------------------------------------------
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam [1:0] RESP_DECERR = 2'b11;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_decerr <= 1'b0;
      ev_slverr <= 1'b0;
    end else begin
      ev_decerr <= (s_bvalid & s_bready & (s_bresp == RESP_DECERR))
                 | (s_rvalid & s_rready & (s_rresp == RESP_DECERR));
      ev_slverr <= (s_bvalid & s_bready & (s_bresp == RESP_SLVERR))
                 | (s_rvalid & s_rready & (s_rresp == RESP_SLVERR));
    end
  end

endmodule
