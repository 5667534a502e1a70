// ============================================================================
// fakeregfile_128x64.v : simulation model of the ASAP7 128x64 register file
// ============================================================================

module fakeregfile_128x64 (
    output reg  [63:0] rdata_out,
    input  wire [ 6:0] raddr_in,
    input  wire        ren_in,
    input  wire [63:0] wdata_in,
    input  wire [ 6:0] waddr_in,
    input  wire        wen_in,
    input  wire [63:0] wmask_in,
    input  wire        rclk,
    input  wire        wclk
);

  localparam WORDS = 128;
  localparam BITS = 64;

  reg [BITS-1:0] mem[0:WORDS-1];

  // Write port, bit mask active high
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read port
  // A read in the same edge as a write to its word returns the old word. The
  // output is not kept after a cycle without a read.
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= {BITS{1'bx}};
    end
  end

endmodule
