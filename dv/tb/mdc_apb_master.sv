// ============================================================================
// mdc_apb_master.sv : APB4 requester tasks for register access
// ============================================================================

module mdc_apb_master (
    input  logic        clk,
    input  logic        rst_n,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [11:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  // Privileged, secure, data
  localparam logic [2:0] PROT_DEFAULT = 3'b001;
  localparam int ERR_ANY = -1;

  int unsigned timeout_cycles = 2000;
  int          accesses;
  int          errors_seen;

  initial begin
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = PROT_DEFAULT;
  end

  // --------------------------------------------------------------------------
  // One transfer: setup phase, then access phases until PREADY
  // --------------------------------------------------------------------------
  // expect_err is 0 or 1 to check PSLVERR, or ERR_ANY to accept either.
  task automatic access (input bit write, input bit [11:0] addr, input bit [31:0] wdata, input bit [3:0] strb,
                         input bit [2:0] prot, input int expect_err, output bit [31:0] rdata, output bit err);
    int waited = 0;
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= write ? wdata : 32'h0;
    pstrb   <= write ? strb : 4'h0;
    pprot   <= prot;
    @(posedge clk);
    penable <= 1'b1;
    do begin
      @(posedge clk);
      if (!rst_n) $fatal(1, "APB %s of %03h cut by reset", write ? "write" : "read", addr);
      if (++waited > int'(timeout_cycles)) $fatal(1, "APB %s of %03h: no PREADY", write ? "write" : "read", addr);
    end while (!pready);
    rdata = prdata;
    err   = pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
    accesses++;
    if (err) errors_seen++;
    if (expect_err != ERR_ANY && err != expect_err[0])
      $fatal(1, "APB %s of %03h: PSLVERR %0d, expected %0d", write ? "write" : "read", addr, err, expect_err);
  endtask

  task automatic write(input bit [11:0] addr, input bit [31:0] data, input bit [3:0] strb = 4'hF,
                       input bit [2:0] prot = PROT_DEFAULT, input int expect_err = 0);
    bit [31:0] read_back;
    bit        err;
    access (1'b1, addr, data, strb, prot, expect_err, read_back, err);
    if (err && expect_err == 0) $fatal(1, "APB write of %03h failed", addr);
  endtask

  task automatic read(input bit [11:0] addr, output bit [31:0] data, input bit [2:0] prot = PROT_DEFAULT,
                      input int expect_err = 0);
    bit err;
    access (1'b0, addr, 32'h0, 4'h0, prot, expect_err, data, err);
    if (err && expect_err == 0) $fatal(1, "APB read of %03h failed", addr);
  endtask

  // Read and compare under a mask
  task automatic check(input bit [11:0] addr, input bit [31:0] expect_value, input bit [31:0] mask = '1);
    bit [31:0] data;
    read(addr, data);
    if ((data & mask) !== (expect_value & mask))
      $fatal(1, "APB read of %03h: %08h, expected %08h under mask %08h", addr, data, expect_value, mask);
  endtask

  // Poll until the masked value matches
  task automatic poll(input bit [11:0] addr, input bit [31:0] expect_value, input bit [31:0] mask,
                      input int unsigned limit);
    bit [31:0] data;
    for (int unsigned i = 0; i < limit; i++) begin
      read(addr, data);
      if ((data & mask) == (expect_value & mask)) return;
    end
    $fatal(1, "APB poll of %03h: %08h never matched %08h under mask %08h", addr, data, expect_value, mask);
  endtask

endmodule
