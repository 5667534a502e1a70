// ============================================================================
// mdc_port_split.v : AXI transaction to 32-byte chunk splitter
// ============================================================================

module mdc_port_split #(
    parameter NUM_CH   = 2,
    parameter CH_IW    = 1,
    parameter TXN_W    = 5,
    parameter SIZE_MAX = 5
) (
    input wire        clk,
    input wire        rst_n,
    input wire [31:0] cfg_amap0,
    input wire [31:0] cfg_amap1,
    input wire [31:0] cfg_amap_xor01,
    input wire [31:0] cfg_amap_xor23,

    // Transaction in
    input  wire             cmd_valid,
    output wire             cmd_ready,
    input  wire [TXN_W-1:0] cmd_txn,
    input  wire [     31:0] cmd_addr,
    input  wire [      7:0] cmd_len,
    input  wire [      2:0] cmd_size,
    input  wire [      1:0] cmd_burst,

    // Chunk out
    output wire             chunk_valid,
    input  wire             chunk_ready,
    output wire [TXN_W-1:0] chunk_txn,
    output wire             chunk_first,
    output wire             chunk_last,
    output wire             chunk_illegal,
    output wire             chunk_decerr,
    output wire [CH_IW-1:0] chunk_ch,
    output wire [      3:0] chunk_bank,
    output wire [     15:0] chunk_row,
    output wire [      5:0] chunk_col,
    output wire [      4:0] chunk_offset,
    output wire [      8:0] chunk_beats,
    output wire [      2:0] chunk_size,
    output wire             chunk_fixed,
    output wire [      4:0] chunk_wrap_mask
);

  localparam TAG_W = TXN_W + 3 + 5 + 9 + 3 + 1 + 5;

  // ------------------------------------------------------------------------
  // Burst class of the incoming transaction
  // ------------------------------------------------------------------------
  wire       cmd_illegal;
  wire       cmd_single;
  wire       cmd_fixed;
  wire [4:0] cmd_wrap_mask;
  wire [3:0] cmd_chunk_wrap_mask;

  mdc_port_burst #(
      .SIZE_MAX(SIZE_MAX)
  ) u_burst (
      .addr_lo        (cmd_addr[4:0]),
      .len            (cmd_len),
      .size           (cmd_size),
      .burst          (cmd_burst),
      .illegal        (cmd_illegal),
      .single         (cmd_single),
      .fixed          (cmd_fixed),
      .wrap_mask      (cmd_wrap_mask),
      .chunk_wrap_mask(cmd_chunk_wrap_mask)
  );

  // ------------------------------------------------------------------------
  // Current transaction
  // ------------------------------------------------------------------------
  reg              cur_valid;
  reg  [TXN_W-1:0] cur_txn;
  reg  [     31:0] cur_addr;
  reg  [      8:0] cur_left;
  reg  [      2:0] cur_size;
  reg              cur_illegal;
  reg              cur_single;
  reg              cur_fixed;
  reg  [      4:0] cur_wrap_mask;
  reg  [      3:0] cur_chunk_wrap_mask;
  reg              cur_first;

  wire             advance;
  wire             gen = cur_valid & advance;

  // Beats up to the end of the chunk
  wire [      4:0] size_mask = ~(5'h1f << cur_size);
  wire [      4:0] aligned_ofs = cur_addr[4:0] & ~size_mask;
  wire [      5:0] bytes_to_end = 6'd32 - {1'b0, aligned_ofs};
  wire [      5:0] beats_to_end = bytes_to_end >> cur_size;
  wire             whole = cur_single | cur_illegal | (cur_left <= {3'd0, beats_to_end});
  wire [      8:0] beats = whole ? cur_left : {3'd0, beats_to_end};

  // Next chunk index, wrapping inside the container for a long WRAP
  wire [     26:0] chunk_inc = cur_addr[31:5] + 27'd1;
  wire [     26:0] wrap_bits = {23'd0, cur_chunk_wrap_mask};
  wire [     26:0] chunk_next = (cur_addr[31:5] & ~wrap_bits) | (chunk_inc & wrap_bits);

  assign cmd_ready = ~cur_valid | (gen & whole);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid <= 1'b0;
      cur_first <= 1'b0;
    end else begin
      if (cmd_valid && cmd_ready) begin
        cur_valid <= 1'b1;
        cur_first <= 1'b1;
      end else if (gen) begin
        cur_valid <= ~whole;
        cur_first <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (cmd_valid && cmd_ready) begin
      cur_txn             <= cmd_txn;
      cur_addr            <= cmd_addr;
      cur_left            <= {1'b0, cmd_len} + 9'd1;
      cur_size            <= cmd_size;
      cur_illegal         <= cmd_illegal;
      cur_single          <= cmd_single;
      cur_fixed           <= cmd_fixed;
      cur_wrap_mask       <= cmd_wrap_mask;
      cur_chunk_wrap_mask <= cmd_chunk_wrap_mask;
    end else if (gen) begin
      cur_addr <= (cur_chunk_wrap_mask != 4'd0) ? {chunk_next, 5'd0} : {chunk_inc, 5'd0};
      cur_left <= cur_left - beats;
    end
  end

  // ------------------------------------------------------------------------
  // Address map pipeline
  // ------------------------------------------------------------------------
  wire [TAG_W-1:0] in_tag = {
    cur_txn, cur_first, whole, cur_illegal, cur_addr[4:0], beats, cur_size, cur_fixed, cur_wrap_mask
  };
  wire [TAG_W-1:0] out_tag;

  assign advance = ~chunk_valid | chunk_ready;

  mdc_addr_map #(
      .NUM_CH(NUM_CH),
      .CH_IW (CH_IW),
      .TAG_W (TAG_W)
  ) u_addr_map (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_amap0     (cfg_amap0),
      .cfg_amap1     (cfg_amap1),
      .cfg_amap_xor01(cfg_amap_xor01),
      .cfg_amap_xor23(cfg_amap_xor23),
      .advance       (advance),
      .in_valid      (cur_valid),
      .in_addr       (cur_addr[31:5]),
      .in_tag        (in_tag),
      .out_valid     (chunk_valid),
      .out_tag       (out_tag),
      .out_ch        (chunk_ch),
      .out_bank      (chunk_bank),
      .out_row       (chunk_row),
      .out_col       (chunk_col),
      .out_decerr    (chunk_decerr)
  );

  assign {
        chunk_txn,
        chunk_first,
        chunk_last,
        chunk_illegal,
        chunk_offset,
        chunk_beats,
        chunk_size,
        chunk_fixed,
        chunk_wrap_mask
    } = out_tag;

endmodule
