// ============================================================================
// tb_port.sv : port front end testbench, NPU and audio ports
// ============================================================================

module tb_port;

  localparam int MAX_CYCLES = 3_000_000;

  logic clk = 1'b0;
  logic done_npu;
  logic done_audio;
  int   seed;
  int   cycles;

  always #1 clk = ~clk;

  // --------------------------------------------------------------------------
  // NPU port, 256 bits, channel bit 8
  // --------------------------------------------------------------------------
`ifndef PORT_AUDIO_ONLY
  port_env #(
      .PORT     (1),
      .DATA_W   (256),
      .CH_BIT   (8),
      .ROW_BASE (15),
      .ROW_BITS (4),
      .BANK_SEL0(5),
      .BANK_SEL1(6),
      .BANK_SEL2(13),
      .BANK_SEL3(14),
      .XOR0     (16'h0003),
      .XOR1     (16'h0005),
      .XOR2     (16'h000a),
      .XOR3     (16'h0000),
      .TRAFFIC  (600)
  ) u_npu (
      .clk (clk),
      .done(done_npu)
  );
`else
  assign done_npu = 1'b1;
`endif

  // --------------------------------------------------------------------------
  // Audio port, 64 bits, channel bit 5, row field low
  // --------------------------------------------------------------------------
  port_env #(
      .PORT     (3),
      .DATA_W   (64),
      .CH_BIT   (5),
      .ROW_BASE (5),
      .ROW_BITS (3),
      .BANK_SEL0(8),
      .BANK_SEL1(9),
      .BANK_SEL2(16),
      .BANK_SEL3(17),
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
    while (!(done_npu === 1'b1 && done_audio === 1'b1)) begin
      @(posedge clk);
      cycles++;
      if (cycles % 20000 == 0 || cycles inside {1, 10, 100, 1000, 5000}) begin
        $display("cycle %0d", cycles);
        $fflush();
      end
      if (cycles > MAX_CYCLES) $fatal(1, "watchdog: %0d cycles without finishing", MAX_CYCLES);
    end
    $display("PASS tb_port seed %0d after %0d cycles", seed, cycles);
    $finish;
  end

endmodule
