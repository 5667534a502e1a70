// ============================================================================
// mdc_port_wbuf.v : write-beat assembly and write-buffer banks
// ============================================================================

module mdc_port_wbuf #(
    parameter NUM_CH      = 2,
    parameter CH_IW       = 1,
    parameter DATA_W      = 128,
    parameter TXN_W       = 4,
    parameter SLOTS       = 16,
    parameter SLOT_IW     = 4,
    parameter OFFER_DEPTH = 4
) (
    input wire clk,
    input wire rst_n,
    input wire ports_open,

    // Chunk descriptors from the splitter
    input  wire             desc_valid,
    output wire             desc_ready,
    input  wire [TXN_W-1:0] desc_txn,
    input  wire             desc_drop,
    input  wire [CH_IW-1:0] desc_ch,
    input  wire [      3:0] desc_bank,
    input  wire [     15:0] desc_row,
    input  wire [      5:0] desc_col,
    input  wire [      4:0] desc_offset,
    input  wire [      8:0] desc_beats,
    input  wire [      2:0] desc_size,
    input  wire             desc_fixed,
    input  wire [      4:0] desc_wrap_mask,

    // AXI write data
    input  wire [  DATA_W-1:0] s_wdata,
    input  wire [DATA_W/8-1:0] s_wstrb,
    input  wire                s_wvalid,
    output wire                s_wready,

    // Chunks to the hazard tracker
    output wire [      NUM_CH-1:0] fe_wr_valid,
    input  wire [      NUM_CH-1:0] fe_wr_ready,
    output wire [    NUM_CH*7-1:0] fe_wr_bslot,
    output wire [    NUM_CH*4-1:0] fe_wr_bank,
    output wire [   NUM_CH*16-1:0] fe_wr_row,
    output wire [    NUM_CH*6-1:0] fe_wr_col,
    output wire [      NUM_CH-1:0] fe_wr_masked,
    output wire [NUM_CH*TXN_W-1:0] entered_txn,

    // Buffer read at launch
    input  wire [    NUM_CH-1:0] wb_rd_valid,
    // Slot fields are seven bits wide, and a bank may need fewer
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  NUM_CH*7-1:0] wb_rd_bslot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [NUM_CH*256-1:0] wb_rd_data,
    output wire [ NUM_CH*32-1:0] wb_rd_strb
);

  `include "mdc_defs.vh"

  localparam BUS_BYTES = DATA_W / 8;
  localparam BUF_W = MDC_CHUNK_W + MDC_CHUNK_STRB_W;
  localparam OFFER_W = SLOT_IW + 4 + 16 + 6 + 1 + TXN_W;
  localparam OFFER_AW = $clog2(OFFER_DEPTH);
  localparam OFFER_CW = $clog2(OFFER_DEPTH + 1);
  localparam FLOP_MAX_BITS = 4096;

  // ------------------------------------------------------------------------
  // Slot allocators
  // ------------------------------------------------------------------------
  wire [NUM_CH-1:0] slot_avail;
  wire [NUM_CH*SLOT_IW-1:0] slot_cand;
  wire [NUM_CH-1:0] slot_alloc;
  wire [NUM_CH*OFFER_CW-1:0] offer_count;
  wire [NUM_CH-1:0] offer_space;

  // ------------------------------------------------------------------------
  // Beat position inside the chunk
  // ------------------------------------------------------------------------
  reg [8:0] beat_cnt;
  reg [4:0] beat_addr_q;
  wire [4:0] beat_addr = (beat_cnt == 9'd0) ? desc_offset : beat_addr_q;
  wire [4:0] size_mask = ~(5'h1f << desc_size);
  wire [4:0] beat_al = beat_addr & ~size_mask;
  wire [4:0] beat_step = beat_al + (5'd1 << desc_size);
  wire [4:0] beat_next   = desc_fixed ? beat_addr
                           : ((beat_addr & ~desc_wrap_mask) | (beat_step & desc_wrap_mask));
  wire chunk_end = (beat_cnt == desc_beats - 9'd1);
  wire need_slot = ~desc_drop & chunk_end;
  wire slot_ok = slot_avail[desc_ch] & offer_space[desc_ch];

  assign s_wready = ports_open & desc_valid & (~need_slot | slot_ok);
  wire beat_take = s_wvalid & s_wready;
  assign desc_ready = beat_take & chunk_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_cnt    <= 9'd0;
      beat_addr_q <= 5'd0;
    end else if (beat_take) begin
      beat_cnt    <= chunk_end ? 9'd0 : beat_cnt + 9'd1;
      beat_addr_q <= beat_next;
    end
  end

  // ------------------------------------------------------------------------
  // Lane placement and merge
  // ------------------------------------------------------------------------
  wire    [  4:0] bus_ofs = beat_addr & ~(BUS_BYTES[4:0] - 5'd1);
  reg     [ 31:0] beat_lanes;
  reg     [ 31:0] beat_strb;
  reg     [255:0] beat_data;
  reg     [255:0] img_data;
  reg     [ 31:0] img_strb;
  reg     [255:0] merge_data;
  reg     [ 31:0] merge_strb;
  integer         b;

  always @(*) begin
    beat_data = {256{1'b0}};
    beat_strb = 32'd0;
    for (b = 0; b < 32; b = b + 1) begin
      beat_lanes[b] = (b[4:0] >= beat_addr) && (b[4:0] <= (beat_al | size_mask));
    end
    for (b = 0; b < BUS_BYTES; b = b + 1) begin
      beat_data[(bus_ofs+b[4:0])*8+:8] = s_wdata[b*8+:8];
      beat_strb[bus_ofs+b[4:0]]        = s_wstrb[b];
    end
    beat_strb = beat_strb & beat_lanes;
    for (b = 0; b < 32; b = b + 1) begin
      merge_data[b*8+:8] = beat_strb[b] ? beat_data[b*8+:8] : img_data[b*8+:8];
    end
    merge_strb = img_strb | beat_strb;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      img_strb <= 32'd0;
    end else if (beat_take) begin
      img_strb <= chunk_end ? 32'd0 : merge_strb;
    end
  end

  always @(posedge clk) begin
    if (beat_take) begin
      img_data <= merge_data;
    end
  end

  // ------------------------------------------------------------------------
  // Completed chunk register
  // ------------------------------------------------------------------------
  reg                cmp_valid;
  reg  [  CH_IW-1:0] cmp_ch;
  reg  [SLOT_IW-1:0] cmp_slot;
  reg  [      255:0] cmp_data;
  reg  [       31:0] cmp_strb;
  reg  [        3:0] cmp_bank;
  reg  [       15:0] cmp_row;
  reg  [        5:0] cmp_col;
  reg  [  TXN_W-1:0] cmp_txn;
  wire               complete = beat_take & need_slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_valid <= 1'b0;
    end else begin
      cmp_valid <= complete;
    end
  end

  always @(posedge clk) begin
    if (complete) begin
      cmp_ch   <= desc_ch;
      cmp_slot <= slot_cand[desc_ch*SLOT_IW+:SLOT_IW];
      cmp_data <= merge_data;
      cmp_strb <= merge_strb;
      cmp_bank <= desc_bank;
      cmp_row  <= desc_row;
      cmp_col  <= desc_col;
      cmp_txn  <= desc_txn;
    end
  end

  // ------------------------------------------------------------------------
  // Per-channel banks
  // ------------------------------------------------------------------------
  genvar c;
  generate
    for (c = 0; c < NUM_CH; c = c + 1) begin : g_ch
      wire               push = cmp_valid & (cmp_ch == c);
      wire [OFFER_W-1:0] head;
      wire [  BUF_W-1:0] rd_word_q;
      wire [SLOT_IW-1:0] head_slot;
      wire               head_masked;

      assign slot_alloc[c] = complete & (desc_ch == c);

      mdc_port_slots #(
          .NUM  (SLOTS),
          .IDX_W(SLOT_IW)
      ) u_slots (
          .clk       (clk),
          .rst_n     (rst_n),
          .alloc     (slot_alloc[c]),
          .free_valid(wb_rd_valid[c]),
          .free_idx  (wb_rd_bslot[c*7+:SLOT_IW]),
          .avail     (slot_avail[c]),
          .cand_idx  (slot_cand[c*SLOT_IW+:SLOT_IW])
      );

      wire               ram_rd_en;
      wire [SLOT_IW-1:0] ram_rd_addr;
      wire [  BUF_W-1:0] ram_rd_word;

      mdc_ram_1r1w #(
          .DEPTH (SLOTS),
          .WIDTH (BUF_W),
          .ADDR_W(SLOT_IW)
      ) u_buf (
          .clk    (clk),
          .wr_en  (push),
          .wr_addr(cmp_slot),
          .wr_data({cmp_strb, cmp_data}),
          .rd_en  (ram_rd_en),
          .rd_addr(ram_rd_addr),
          .rd_data(ram_rd_word)
      );

      // Two-cycle read
      // A flop array has no address register of its own, so its request is
      // registered ahead of the read mux. A macro read is registered after.
      if (SLOTS * BUF_W <= FLOP_MAX_BITS) begin : g_flop_read
        reg               rd_valid_q;
        reg [SLOT_IW-1:0] rd_slot_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            rd_valid_q <= 1'b0;
          end else begin
            rd_valid_q <= wb_rd_valid[c];
          end
        end

        always @(posedge clk) begin
          if (wb_rd_valid[c]) begin
            rd_slot_q <= wb_rd_bslot[c*7+:SLOT_IW];
          end
        end

        assign ram_rd_en   = rd_valid_q;
        assign ram_rd_addr = rd_slot_q;
        assign rd_word_q   = ram_rd_word;
      end else begin : g_macro_read
        reg [BUF_W-1:0] rd_word_hold_q;

        always @(posedge clk) begin
          rd_word_hold_q <= ram_rd_word;
        end

        assign ram_rd_en   = wb_rd_valid[c];
        assign ram_rd_addr = wb_rd_bslot[c*7+:SLOT_IW];
        assign rd_word_q   = rd_word_hold_q;
      end

      assign wb_rd_data[c*256+:256] = rd_word_q[255:0];
      assign wb_rd_strb[c*32+:32]   = rd_word_q[BUF_W-1:256];

      mdc_port_fifo #(
          .WIDTH (OFFER_W),
          .DEPTH (OFFER_DEPTH),
          .ADDR_W(OFFER_AW),
          .CNT_W (OFFER_CW)
      ) u_offer (
          .clk       (clk),
          .rst_n     (rst_n),
          .push      (push),
          .push_data ({cmp_slot, cmp_bank, cmp_row, cmp_col, ~&cmp_strb, cmp_txn}),
          .pop       (fe_wr_ready[c]),
          .head_valid(fe_wr_valid[c]),
          .head_data (head),
          .count     (offer_count[c*OFFER_CW+:OFFER_CW])
      );

      // One completed chunk may be in flight, so leave room for it
      assign offer_space[c] = (offer_count[c*OFFER_CW+:OFFER_CW] < OFFER_DEPTH - 1);

      assign {head_slot, fe_wr_bank[c*4 +: 4], fe_wr_row[c*16 +: 16],
                    fe_wr_col[c*6 +: 6], head_masked, entered_txn[c*TXN_W +: TXN_W]} = head;
      assign fe_wr_bslot[c*7+:7] = {{(7 - SLOT_IW) {1'b0}}, head_slot};
      assign fe_wr_masked[c] = head_masked;
    end
  endgenerate

endmodule
