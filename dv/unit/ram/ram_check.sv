// ============================================================================
// ram_check.sv : random traffic and reference model for one RAM
// ============================================================================

module ram_check #(
    parameter int DEPTH  = 32,
    parameter int WIDTH  = 32,
    parameter int ADDR_W = 5,
    parameter int CYCLES = 4000
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   errors
);

  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;

  mdc_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // ==========================================================================
  // Reference
  // ==========================================================================
  logic [WIDTH-1:0] model        [DEPTH];
  logic [WIDTH-1:0] expect_q;
  bit               expect_valid;
  int               reads;
  int               collisions;

  function automatic logic [WIDTH-1:0] rand_word();
    logic [WIDTH-1:0] w;
    for (int i = 0; i < WIDTH; i += 32) w = {w, $urandom};
    return w;
  endfunction

  // Reads see the word before a same-cycle write
  always @(posedge clk) begin
    if (done === 1'b0 && start) begin
      if (expect_valid && rd_data !== expect_q) begin
        $display("ERROR RAM %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rd_data, expect_q);
        errors++;
      end
      if (rd_en) begin
        expect_q = model[rd_addr];
        expect_valid = 1;
        reads++;
        if (wr_en && wr_addr == rd_addr) collisions++;
      end
      if (wr_en) model[wr_addr] = wr_data;
    end
  end

  // ==========================================================================
  // Traffic
  // ==========================================================================
  initial begin
    done = 1'b0;
    errors = 0;
    reads = 0;
    collisions = 0;
    expect_valid = 0;
    wr_en = 1'b0;
    rd_en = 1'b0;
    wait (start);

    // Fill every word first
    for (int a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      wr_en   = 1'b1;
      wr_addr = ADDR_W'(a);
      wr_data = rand_word();
      rd_en   = 1'b0;
    end

    for (int c = 0; c < CYCLES; c++) begin
      @(negedge clk);
      wr_en   = ($urandom_range(0, 2) != 0);
      wr_addr = ADDR_W'($urandom_range(0, DEPTH - 1));
      wr_data = rand_word();
      rd_en   = ($urandom_range(0, 2) != 0);
      rd_addr = ($urandom_range(0, 3) == 0) ? wr_addr : ADDR_W'($urandom_range(0, DEPTH - 1));
      if (!rd_en) rd_addr = ADDR_W'($urandom);
    end

    @(negedge clk);
    wr_en = 1'b0;
    rd_en = 1'b0;
    repeat (4) @(negedge clk);
    if (reads < CYCLES / 2 || collisions == 0) begin
      $display("ERROR RAM %0dx%0d: traffic too thin (%0d reads, %0d collisions)", DEPTH, WIDTH,
               reads, collisions);
      errors++;
    end
    done = 1'b1;
  end

endmodule
