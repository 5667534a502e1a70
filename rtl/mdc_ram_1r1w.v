// ============================================================================
// mdc_ram_1r1w.v : one-read one-write RAM wrapper
// ============================================================================

module mdc_ram_1r1w #(
    parameter DEPTH  = 32,
    parameter WIDTH  = 32,
    parameter ADDR_W = 5
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  // ==========================================================================
  // Macro choice
  // ==========================================================================
  localparam [1:0] MACRO_32X46 = 2'd0;
  localparam [1:0] MACRO_64X64 = 2'd1;
  localparam [1:0] MACRO_128X64 = 2'd2;

  // Macro areas in thousandths of a square micron, from the platform library
  localparam AREA_32X46 = 82413;
  localparam AREA_64X64 = 229324;
  localparam AREA_128X64 = 275188;

  function integer tiled_area;
    input integer depth;
    input integer width;
    input integer words;
    input integer bits;
    input integer area;
    begin
      tiled_area = ((depth + words - 1) / words) * ((width + bits - 1) / bits) * area;
    end
  endfunction

  function [1:0] cheapest_macro;
    input integer depth;
    input integer width;
    integer area_small;
    integer area_mid;
    integer area_deep;
    begin
      area_small = tiled_area(depth, width, 32, 46, AREA_32X46);
      area_mid   = tiled_area(depth, width, 64, 64, AREA_64X64);
      area_deep  = tiled_area(depth, width, 128, 64, AREA_128X64);
      if ((area_small <= area_mid) && (area_small <= area_deep)) begin
        cheapest_macro = MACRO_32X46;
      end else if (area_mid <= area_deep) begin
        cheapest_macro = MACRO_64X64;
      end else begin
        cheapest_macro = MACRO_128X64;
      end
    end
  endfunction

`ifdef MDC_RAM_MACROS
  localparam FLOP_MAX_BITS = 4096;
  localparam USE_MACROS = (DEPTH * WIDTH > FLOP_MAX_BITS);
`else
  localparam USE_MACROS = 0;
`endif

  localparam [1:0] MACRO_KIND = cheapest_macro(DEPTH, WIDTH);
  localparam MACRO_WORDS = (MACRO_KIND == MACRO_32X46) ? 32 : (MACRO_KIND == MACRO_64X64) ? 64 : 128;
  localparam MACRO_BITS = (MACRO_KIND == MACRO_32X46) ? 46 : 64;
  localparam MACRO_AW = $clog2(MACRO_WORDS);
  localparam TILE_ROWS = (DEPTH + MACRO_WORDS - 1) / MACRO_WORDS;
  localparam TILE_COLS = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
  localparam ROW_W = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;
  localparam PAD_W = TILE_COLS * MACRO_BITS - WIDTH;

  generate
    if (!USE_MACROS) begin : g_flops

      // ======================================================================
      // Flop array
      // ======================================================================
      reg [WIDTH-1:0] ram_mem  [0:DEPTH-1];
      reg [WIDTH-1:0] ram_rd_q;

      always @(posedge clk) begin
        if (wr_en) begin
          ram_mem[wr_addr] <= wr_data;
        end
        if (rd_en) begin
          ram_rd_q <= ram_mem[rd_addr];
        end
      end

      assign rd_data = ram_rd_q;

    end else begin : g_macros

      // ======================================================================
      // Tiled register-file macros
      // ======================================================================
      wire [MACRO_AW-1:0] tile_wr_addr;
      wire [MACRO_AW-1:0] tile_rd_addr;
      wire [ROW_W-1:0] tile_wr_row;
      wire [ROW_W-1:0] tile_rd_row;
      wire [TILE_COLS*MACRO_BITS-1:0] tile_wr_data;
      wire [TILE_ROWS*TILE_COLS*MACRO_BITS-1:0] tile_rd_data;

      // Address split
      if (ADDR_W > MACRO_AW) begin : g_rows
        assign tile_wr_addr = wr_addr[MACRO_AW-1:0];
        assign tile_rd_addr = rd_addr[MACRO_AW-1:0];
        assign tile_wr_row  = wr_addr[ADDR_W-1:MACRO_AW];
        assign tile_rd_row  = rd_addr[ADDR_W-1:MACRO_AW];
      end else begin : g_one_row
        assign tile_wr_addr = {{(MACRO_AW - ADDR_W) {1'b0}}, wr_addr};
        assign tile_rd_addr = {{(MACRO_AW - ADDR_W) {1'b0}}, rd_addr};
        assign tile_wr_row  = {ROW_W{1'b0}};
        assign tile_rd_row  = {ROW_W{1'b0}};
      end

      if (PAD_W > 0) begin : g_pad
        assign tile_wr_data = {{PAD_W{1'b0}}, wr_data};
      end else begin : g_no_pad
        assign tile_wr_data = wr_data;
      end

      // Tiles
      genvar row;
      genvar col;
      for (row = 0; row < TILE_ROWS; row = row + 1) begin : g_row
        wire tile_wen = wr_en && (tile_wr_row == row);
        wire tile_ren = rd_en && (tile_rd_row == row);

        for (col = 0; col < TILE_COLS; col = col + 1) begin : g_col
          localparam TILE = row * TILE_COLS + col;

          if (MACRO_KIND == MACRO_32X46) begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rdata_out(tile_rd_data[TILE*MACRO_BITS+:MACRO_BITS]),
                .raddr_in (tile_rd_addr),
                .ren_in   (tile_ren),
                .wdata_in (tile_wr_data[col*MACRO_BITS+:MACRO_BITS]),
                .waddr_in (tile_wr_addr),
                .wen_in   (tile_wen),
                .wmask_in ({MACRO_BITS{1'b1}}),
                .rclk     (clk),
                .wclk     (clk)
            );
          end else if (MACRO_KIND == MACRO_64X64) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rdata_out(tile_rd_data[TILE*MACRO_BITS+:MACRO_BITS]),
                .raddr_in (tile_rd_addr),
                .ren_in   (tile_ren),
                .wdata_in (tile_wr_data[col*MACRO_BITS+:MACRO_BITS]),
                .waddr_in (tile_wr_addr),
                .wen_in   (tile_wen),
                .wmask_in ({MACRO_BITS{1'b1}}),
                .rclk     (clk),
                .wclk     (clk)
            );
          end else begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rdata_out(tile_rd_data[TILE*MACRO_BITS+:MACRO_BITS]),
                .raddr_in (tile_rd_addr),
                .ren_in   (tile_ren),
                .wdata_in (tile_wr_data[col*MACRO_BITS+:MACRO_BITS]),
                .waddr_in (tile_wr_addr),
                .wen_in   (tile_wen),
                .wmask_in ({MACRO_BITS{1'b1}}),
                .rclk     (clk),
                .wclk     (clk)
            );
          end
        end
      end

      // Row select and hold
      // The macro output is undefined after a cycle without a read, so the
      // last read word is kept in flops to give the wrapper its hold behavior.
      reg ram_rd_en_q;
      reg [ROW_W-1:0] ram_rd_row_q;
      reg [WIDTH-1:0] ram_hold_q;

      wire [TILE_COLS*MACRO_BITS-1:0] ram_row_data =
          tile_rd_data[ram_rd_row_q*TILE_COLS*MACRO_BITS+:TILE_COLS*MACRO_BITS];

      always @(posedge clk) begin
        ram_rd_en_q <= rd_en;
        if (rd_en) begin
          ram_rd_row_q <= tile_rd_row;
        end
        if (ram_rd_en_q) begin
          ram_hold_q <= ram_row_data[WIDTH-1:0];
        end
      end

      assign rd_data = ram_rd_en_q ? ram_row_data[WIDTH-1:0] : ram_hold_q;

      wire ram_unused = ^{ram_row_data};

    end
  endgenerate

endmodule
