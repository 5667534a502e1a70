// ============================================================================
// tb_port.sv : port front end testbench, NPU and audio ports
// ============================================================================

module tb_port;

  localparam int MAX_CYCLES = 3_000_000;

  logic clk;
  logic done_npu;
  logic done_audio;
  int   seed;
  int   cycles;

  // The clock starts after the resets have been asserted
  initial begin
    clk = 1'b0;
    #4;
    forever #1 clk = ~clk;
  end

  // --------------------------------------------------------------------------
  // NPU port, 256 bits, channel every 256 bytes
  // --------------------------------------------------------------------------
  port_env #(
      .PORT     (1),
      .DATA_W   (256),
      .CH_BIT   (3),
      .ROW_BASE (10),
      .ROW_BITS (13),
      .BANK_SEL0(0),
      .BANK_SEL1(1),
      .BANK_SEL2(8),
      .BANK_SEL3(9),
      .XOR0     (16'h0003),
      .XOR1     (16'h0005),
      .XOR2     (16'h000a),
      .XOR3     (16'h0000),
      .TRAFFIC  (600)
  ) u_npu (
      .clk (clk),
      .done(done_npu)
  );

  // --------------------------------------------------------------------------
  // Audio port, 64 bits, channel every chunk, row field low
  // --------------------------------------------------------------------------
  port_env #(
      .PORT     (3),
      .DATA_W   (64),
      .CH_BIT   (0),
      .ROW_BASE (0),
      .ROW_BITS (14),
      .BANK_SEL0(14),
      .BANK_SEL1(15),
      .BANK_SEL2(22),
      .BANK_SEL3(23),
      .XOR0     (16'h0005),
      .XOR1     (16'h0002),
      .XOR2     (16'h0000),
      .XOR3     (16'h0007),
      .TRAFFIC  (400)
  ) u_audio (
      .clk (clk),
      .done(done_audio)
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycles = 0;
    repeat (10) @(posedge clk);
    while (!(done_npu === 1'b1 && done_audio === 1'b1)) begin
      @(posedge clk);
      cycles++;
      if (cycles % 100000 == 0) begin
        $display("cycle %0d", cycles);
        $fflush();
      end
      if (cycles > MAX_CYCLES) $fatal(1, "watchdog: %0d cycles without finishing", MAX_CYCLES);
    end
    $display("PASS tb_port seed %0d after %0d cycles", seed, cycles);
    $finish;
  end

endmodule
