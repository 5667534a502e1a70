// ============================================================================
// port_pkg.sv : transaction classes for the port testbench
// ============================================================================

package port_pkg;

  localparam int MAX_BYTES = 32;

  localparam bit [1:0] BURST_FIXED = 2'b00;
  localparam bit [1:0] BURST_INCR = 2'b01;
  localparam bit [1:0] BURST_WRAP = 2'b10;

  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_SLVERR = 2'b10;
  localparam bit [1:0] RESP_DECERR = 2'b11;

  // --------------------------------------------------------------------------
  // One AXI transaction as the master issues it
  // --------------------------------------------------------------------------
  class AxiTxn;
    bit                   write;
    bit [            5:0] id;
    bit [           31:0] addr;
    bit [            7:0] len;
    bit [            2:0] size;
    bit [            1:0] burst;
    bit                   illegal;
    bit [MAX_BYTES*8-1:0] wdata     [$];
    bit [  MAX_BYTES-1:0] wstrb     [$];
    bit [            1:0] exp_bresp;
    bit [MAX_BYTES*8-1:0] exp_rdata [$];
    bit [  MAX_BYTES-1:0] exp_lanes [$];
    bit [            1:0] exp_rresp [$];
    bit [           31:0] chunks    [$];
    int                   got;
  endclass

  // --------------------------------------------------------------------------
  // State shared by the master, checker and responder processes
  // --------------------------------------------------------------------------
  class PortState;
    AxiTxn          aw_q             [ $];
    AxiTxn          w_q              [ $];
    AxiTxn          ar_q             [ $];
    AxiTxn          exp_b            [ $];
    AxiTxn          exp_r            [64]          [$];
    int             wr_busy[bit            [31:0]];
    int             rd_busy[bit            [31:0]];
    int             wr_out;
    int             rd_out;
    AxiTxn          aw_prime;
    AxiTxn          ar_prime;
    bit     [255:0] resp_mem[bit           [26:0]];
    bit     [255:0] model_mem[bit          [26:0]];
    longint         op_seq;
    int             cnt_decerr_beats;
    int             cnt_slverr_beats;
    int             cnt_okay_beats;
    int             cnt_b_okay;
    int             cnt_b_decerr;
    int             cnt_b_slverr;
    int             cnt_narrow;
    int             cnt_wrap;
    int             cnt_fixed;
    int             cnt_unaligned;
    int             cnt_ev_decerr;
    int             cnt_ev_slverr;
    int             cnt_first_cycle;
  endclass

  // --------------------------------------------------------------------------
  // AXI address of beat n
  // --------------------------------------------------------------------------
  function automatic bit [31:0] beat_addr(AxiTxn t, int n);
    bit [31:0] nbytes;
    bit [31:0] aligned;
    bit [31:0] container;
    bit [31:0] lower;
    bit [31:0] a;
    nbytes  = 32'd1 << t.size;
    aligned = t.addr & ~(nbytes - 1);
    case (t.burst)
      BURST_FIXED: return t.addr;
      BURST_WRAP: begin
        container = nbytes * (t.len + 1);
        lower     = t.addr & ~(container - 1);
        a         = t.addr + n * nbytes;
        if (a >= lower + container) a = a - container;
        return a;
      end
      default:     return (n == 0) ? t.addr : aligned + n * nbytes;
    endcase
  endfunction

endpackage
