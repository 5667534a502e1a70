// ============================================================================
// tb_ram.sv : RAM wrapper testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_ram;

  localparam int WATCHDOG_CYCLES = 200000;

  logic clk;
  logic start;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ==========================================================================
  // Sizes of the port buffers and a few odd shapes
  // ==========================================================================
  logic [7:0] done;
  int         errors[8];

  ram_check #(
      .DEPTH (48),
      .WIDTH (256),
      .ADDR_W(6)
  ) u_rb_cpu (
      .clk(clk),
      .start(start),
      .done(done[0]),
      .errors(errors[0])
  );
  ram_check #(
      .DEPTH (128),
      .WIDTH (256),
      .ADDR_W(7)
  ) u_rb_npu (
      .clk(clk),
      .start(start),
      .done(done[1]),
      .errors(errors[1])
  );
  ram_check #(
      .DEPTH (16),
      .WIDTH (288),
      .ADDR_W(4)
  ) u_wb_cpu (
      .clk(clk),
      .start(start),
      .done(done[2]),
      .errors(errors[2])
  );
  ram_check #(
      .DEPTH (32),
      .WIDTH (288),
      .ADDR_W(5)
  ) u_wb_npu (
      .clk(clk),
      .start(start),
      .done(done[3]),
      .errors(errors[3])
  );
  ram_check #(
      .DEPTH (16),
      .WIDTH (256),
      .ADDR_W(4)
  ) u_rb_aud (
      .clk(clk),
      .start(start),
      .done(done[4]),
      .errors(errors[4])
  );
  ram_check #(
      .DEPTH (4),
      .WIDTH (288),
      .ADDR_W(2)
  ) u_wb_aud (
      .clk(clk),
      .start(start),
      .done(done[5]),
      .errors(errors[5])
  );
  ram_check #(
      .DEPTH (96),
      .WIDTH (46),
      .ADDR_W(7)
  ) u_rows3 (
      .clk(clk),
      .start(start),
      .done(done[6]),
      .errors(errors[6])
  );
  ram_check #(
      .DEPTH (200),
      .WIDTH (40),
      .ADDR_W(8)
  ) u_rows2 (
      .clk(clk),
      .start(start),
      .done(done[7]),
      .errors(errors[7])
  );

  // ==========================================================================
  // Build check
  // ==========================================================================
`ifdef MDC_RAM_MACROS
  localparam bit MACROS = 1;
`else
  localparam bit MACROS = 0;
`endif

  int build_errors;

  task automatic expect_build(input string name, input int use_macros, input int kind,
                              input bit tiled, input int want_kind);
    if (use_macros != (MACROS && tiled)) begin
      $display("ERROR %s: macro use %0d, expected %0d", name, use_macros, MACROS && tiled);
      build_errors++;
    end
    if (tiled && kind != want_kind) begin
      $display("ERROR %s: macro kind %0d, expected %0d", name, kind, want_kind);
      build_errors++;
    end
  endtask

  initial begin : main
    int seed;
    int total;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    build_errors = 0;
    start = 1'b0;

    // Macro kinds are 0 for 32x46, 1 for 64x64 and 2 for 128x64
    expect_build("48x256", u_rb_cpu.u_ram.USE_MACROS, u_rb_cpu.u_ram.MACRO_KIND, 1, 1);
    expect_build("128x256", u_rb_npu.u_ram.USE_MACROS, u_rb_npu.u_ram.MACRO_KIND, 1, 2);
    expect_build("16x288", u_wb_cpu.u_ram.USE_MACROS, u_wb_cpu.u_ram.MACRO_KIND, 1, 0);
    expect_build("32x288", u_wb_npu.u_ram.USE_MACROS, u_wb_npu.u_ram.MACRO_KIND, 1, 0);
    expect_build("16x256", u_rb_aud.u_ram.USE_MACROS, u_rb_aud.u_ram.MACRO_KIND, 0, 0);
    expect_build("4x288", u_wb_aud.u_ram.USE_MACROS, u_wb_aud.u_ram.MACRO_KIND, 0, 0);
    expect_build("96x46", u_rows3.u_ram.USE_MACROS, u_rows3.u_ram.MACRO_KIND, 1, 0);
    expect_build("200x40", u_rows2.u_ram.USE_MACROS, u_rows2.u_ram.MACRO_KIND, 1, 2);

    repeat (3) @(negedge clk);
    start = 1'b1;
    wait (&done);
    total = build_errors;
    foreach (errors[i]) total += errors[i];
    $display("RESULT RAM wrapper, %s build: %0d errors", MACROS ? "macro" : "flop", total);
    if (total != 0) $fatal(1, "FAIL tb_ram");
    $display("PASS tb_ram");
    $finish;
  end

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $fatal(1, "watchdog expired");
  end

endmodule
