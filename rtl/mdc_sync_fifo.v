// ============================================================================
// mdc_sync_fifo.v : small show-ahead flop FIFO
// ============================================================================

module mdc_sync_fifo #(
    parameter DEPTH = 8,
    parameter WIDTH = 8,
    parameter CNT_W = $clog2(DEPTH + 1)
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             push,
    input  wire [WIDTH-1:0] push_data,
    input  wire             pop,
    output wire [WIDTH-1:0] head_data,
    output wire             empty,
    output wire             full,
    output wire [CNT_W-1:0] count
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam [31:0] LAST_WORD = DEPTH - 1;
  localparam [31:0] DEPTH_WORD = DEPTH;
  localparam [PTR_W-1:0] LAST = LAST_WORD[PTR_W-1:0];
  localparam [CNT_W-1:0] DEPTH_CNT = DEPTH_WORD[CNT_W-1:0];

  reg  [WIDTH-1:0] fifo_mem                        [0:DEPTH-1];
  reg  [PTR_W-1:0] fifo_wr_ptr;
  reg  [PTR_W-1:0] fifo_rd_ptr;
  reg  [CNT_W-1:0] fifo_count;
  reg              fifo_empty_q;
  reg              fifo_full_q;

  wire             fifo_push = push && !full;
  wire             fifo_pop = pop && !empty;
  wire             grow = fifo_push && !fifo_pop;
  wire             shrink = fifo_pop && !fifo_push;

  // --------------------------------------------------------------------------
  // Pointers and count
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr <= {PTR_W{1'b0}};
      fifo_rd_ptr <= {PTR_W{1'b0}};
      fifo_count  <= {CNT_W{1'b0}};
    end else begin
      if (fifo_push) begin
        fifo_wr_ptr <= (fifo_wr_ptr == LAST) ? {PTR_W{1'b0}} : fifo_wr_ptr + 1'b1;
      end

      if (fifo_pop) begin
        fifo_rd_ptr <= (fifo_rd_ptr == LAST) ? {PTR_W{1'b0}} : fifo_rd_ptr + 1'b1;
      end

      if (grow) begin
        fifo_count <= fifo_count + 1'b1;
      end else if (shrink) begin
        fifo_count <= fifo_count - 1'b1;
      end
    end
  end

  // Flags from the next count, so that they leave flops
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_empty_q <= 1'b1;
      fifo_full_q  <= 1'b0;
    end else begin
      if (grow) begin
        fifo_empty_q <= 1'b0;
        fifo_full_q  <= (fifo_count == DEPTH_CNT - 1'b1);
      end else if (shrink) begin
        fifo_empty_q <= (fifo_count == {{(CNT_W - 1) {1'b0}}, 1'b1});
        fifo_full_q  <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (fifo_push) begin
      fifo_mem[fifo_wr_ptr] <= push_data;
    end
  end

  assign head_data = fifo_mem[fifo_rd_ptr];
  assign empty = fifo_empty_q;
  assign full = fifo_full_q;
  assign count = fifo_count;

endmodule
