// ============================================================================
// tb_gate_reset.v : X-start reset check of mdc_top
// ============================================================================
`timescale 1ps / 1ps

module tb_gate_reset;

  localparam NUM_CH       = 2;
  localparam PERIOD       = 1666;
  localparam RESET_CYCLES = 8;
  localparam CHECK_CYCLES = 64;
  localparam CONTROL_W    = 24 + 6 * NUM_CH;
  localparam PAYLOAD_W    = 678 + 194 * NUM_CH;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  reg                   clk;
  reg                   rst_n;
  reg  [5:0]            axi0_awid;
  reg  [31:0]           axi0_awaddr;
  reg  [7:0]            axi0_awlen;
  reg  [2:0]            axi0_awsize;
  reg  [1:0]            axi0_awburst;
  reg                   axi0_awlock;
  reg  [3:0]            axi0_awcache;
  reg  [2:0]            axi0_awprot;
  reg  [3:0]            axi0_awqos;
  reg                   axi0_awvalid;
  reg  [127:0]          axi0_wdata;
  reg  [15:0]           axi0_wstrb;
  reg                   axi0_wlast;
  reg                   axi0_wvalid;
  reg                   axi0_bready;
  reg  [5:0]            axi0_arid;
  reg  [31:0]           axi0_araddr;
  reg  [7:0]            axi0_arlen;
  reg  [2:0]            axi0_arsize;
  reg  [1:0]            axi0_arburst;
  reg                   axi0_arlock;
  reg  [3:0]            axi0_arcache;
  reg  [2:0]            axi0_arprot;
  reg  [3:0]            axi0_arqos;
  reg                   axi0_arvalid;
  reg                   axi0_rready;
  reg  [5:0]            axi1_awid;
  reg  [31:0]           axi1_awaddr;
  reg  [7:0]            axi1_awlen;
  reg  [2:0]            axi1_awsize;
  reg  [1:0]            axi1_awburst;
  reg                   axi1_awlock;
  reg  [3:0]            axi1_awcache;
  reg  [2:0]            axi1_awprot;
  reg  [3:0]            axi1_awqos;
  reg                   axi1_awvalid;
  reg  [255:0]          axi1_wdata;
  reg  [31:0]           axi1_wstrb;
  reg                   axi1_wlast;
  reg                   axi1_wvalid;
  reg                   axi1_bready;
  reg  [5:0]            axi1_arid;
  reg  [31:0]           axi1_araddr;
  reg  [7:0]            axi1_arlen;
  reg  [2:0]            axi1_arsize;
  reg  [1:0]            axi1_arburst;
  reg                   axi1_arlock;
  reg  [3:0]            axi1_arcache;
  reg  [2:0]            axi1_arprot;
  reg  [3:0]            axi1_arqos;
  reg                   axi1_arvalid;
  reg                   axi1_rready;
  reg  [5:0]            axi2_awid;
  reg  [31:0]           axi2_awaddr;
  reg  [7:0]            axi2_awlen;
  reg  [2:0]            axi2_awsize;
  reg  [1:0]            axi2_awburst;
  reg                   axi2_awlock;
  reg  [3:0]            axi2_awcache;
  reg  [2:0]            axi2_awprot;
  reg  [3:0]            axi2_awqos;
  reg                   axi2_awvalid;
  reg  [127:0]          axi2_wdata;
  reg  [15:0]           axi2_wstrb;
  reg                   axi2_wlast;
  reg                   axi2_wvalid;
  reg                   axi2_bready;
  reg  [5:0]            axi2_arid;
  reg  [31:0]           axi2_araddr;
  reg  [7:0]            axi2_arlen;
  reg  [2:0]            axi2_arsize;
  reg  [1:0]            axi2_arburst;
  reg                   axi2_arlock;
  reg  [3:0]            axi2_arcache;
  reg  [2:0]            axi2_arprot;
  reg  [3:0]            axi2_arqos;
  reg                   axi2_arvalid;
  reg                   axi2_rready;
  reg  [1:0]            axi2_urgency;
  reg  [5:0]            axi3_awid;
  reg  [31:0]           axi3_awaddr;
  reg  [7:0]            axi3_awlen;
  reg  [2:0]            axi3_awsize;
  reg  [1:0]            axi3_awburst;
  reg                   axi3_awlock;
  reg  [3:0]            axi3_awcache;
  reg  [2:0]            axi3_awprot;
  reg  [3:0]            axi3_awqos;
  reg                   axi3_awvalid;
  reg  [63:0]           axi3_wdata;
  reg  [7:0]            axi3_wstrb;
  reg                   axi3_wlast;
  reg                   axi3_wvalid;
  reg                   axi3_bready;
  reg  [5:0]            axi3_arid;
  reg  [31:0]           axi3_araddr;
  reg  [7:0]            axi3_arlen;
  reg  [2:0]            axi3_arsize;
  reg  [1:0]            axi3_arburst;
  reg                   axi3_arlock;
  reg  [3:0]            axi3_arcache;
  reg  [2:0]            axi3_arprot;
  reg  [3:0]            axi3_arqos;
  reg                   axi3_arvalid;
  reg                   axi3_rready;
  reg                   apb_psel;
  reg                   apb_penable;
  reg                   apb_pwrite;
  reg  [11:0]           apb_paddr;
  reg  [31:0]           apb_pwdata;
  reg  [3:0]            apb_pstrb;
  reg  [2:0]            apb_pprot;
  reg  [NUM_CH-1:0]     phy_rd_valid;
  reg  [NUM_CH*128-1:0] phy_rd_data;
  reg  [NUM_CH-1:0]     phy_freq_ack;
  reg  [NUM_CH-1:0]     phy_upd_req;
  reg  [NUM_CH-1:0]     phy_train_req;
  reg  [NUM_CH-1:0]     phy_train_done;
  reg  [NUM_CH-1:0]     phy_init_ack;
  reg                   clkm_ack;
  wire                  axi0_awready;
  wire                  axi0_wready;
  wire [5:0]            axi0_bid;
  wire [1:0]            axi0_bresp;
  wire                  axi0_bvalid;
  wire                  axi0_arready;
  wire [5:0]            axi0_rid;
  wire [127:0]          axi0_rdata;
  wire [1:0]            axi0_rresp;
  wire                  axi0_rlast;
  wire                  axi0_rvalid;
  wire                  axi1_awready;
  wire                  axi1_wready;
  wire [5:0]            axi1_bid;
  wire [1:0]            axi1_bresp;
  wire                  axi1_bvalid;
  wire                  axi1_arready;
  wire [5:0]            axi1_rid;
  wire [255:0]          axi1_rdata;
  wire [1:0]            axi1_rresp;
  wire                  axi1_rlast;
  wire                  axi1_rvalid;
  wire                  axi2_awready;
  wire                  axi2_wready;
  wire [5:0]            axi2_bid;
  wire [1:0]            axi2_bresp;
  wire                  axi2_bvalid;
  wire                  axi2_arready;
  wire [5:0]            axi2_rid;
  wire [127:0]          axi2_rdata;
  wire [1:0]            axi2_rresp;
  wire                  axi2_rlast;
  wire                  axi2_rvalid;
  wire                  axi3_awready;
  wire                  axi3_wready;
  wire [5:0]            axi3_bid;
  wire [1:0]            axi3_bresp;
  wire                  axi3_bvalid;
  wire                  axi3_arready;
  wire [5:0]            axi3_rid;
  wire [63:0]           axi3_rdata;
  wire [1:0]            axi3_rresp;
  wire                  axi3_rlast;
  wire                  axi3_rvalid;
  wire [31:0]           apb_prdata;
  wire                  apb_pready;
  wire                  apb_pslverr;
  wire [NUM_CH-1:0]     phy_cmd_valid;
  wire [NUM_CH*5-1:0]   phy_cmd_op;
  wire [NUM_CH*4-1:0]   phy_cmd_bank;
  wire [NUM_CH*16-1:0]  phy_cmd_row;
  wire [NUM_CH*6-1:0]   phy_cmd_col;
  wire [NUM_CH-1:0]     phy_cmd_ap;
  wire [NUM_CH*8-1:0]   phy_cmd_mra;
  wire [NUM_CH*8-1:0]   phy_cmd_mrop;
  wire [NUM_CH-1:0]     phy_wr_valid;
  wire [NUM_CH*128-1:0] phy_wr_data;
  wire [NUM_CH*16-1:0]  phy_wr_mask;
  wire [NUM_CH-1:0]     phy_freq_req;
  wire [NUM_CH*2-1:0]   phy_freq_fsp;
  wire [NUM_CH-1:0]     phy_upd_ack;
  wire [NUM_CH-1:0]     phy_train_start;
  wire [NUM_CH-1:0]     phy_init_req;
  wire                  clkm_req;
  wire [1:0]            clkm_fsp;
  wire                  irq;

  mdc_top u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .axi0_awid       (axi0_awid),
      .axi0_awaddr     (axi0_awaddr),
      .axi0_awlen      (axi0_awlen),
      .axi0_awsize     (axi0_awsize),
      .axi0_awburst    (axi0_awburst),
      .axi0_awlock     (axi0_awlock),
      .axi0_awcache    (axi0_awcache),
      .axi0_awprot     (axi0_awprot),
      .axi0_awqos      (axi0_awqos),
      .axi0_awvalid    (axi0_awvalid),
      .axi0_awready    (axi0_awready),
      .axi0_wdata      (axi0_wdata),
      .axi0_wstrb      (axi0_wstrb),
      .axi0_wlast      (axi0_wlast),
      .axi0_wvalid     (axi0_wvalid),
      .axi0_wready     (axi0_wready),
      .axi0_bid        (axi0_bid),
      .axi0_bresp      (axi0_bresp),
      .axi0_bvalid     (axi0_bvalid),
      .axi0_bready     (axi0_bready),
      .axi0_arid       (axi0_arid),
      .axi0_araddr     (axi0_araddr),
      .axi0_arlen      (axi0_arlen),
      .axi0_arsize     (axi0_arsize),
      .axi0_arburst    (axi0_arburst),
      .axi0_arlock     (axi0_arlock),
      .axi0_arcache    (axi0_arcache),
      .axi0_arprot     (axi0_arprot),
      .axi0_arqos      (axi0_arqos),
      .axi0_arvalid    (axi0_arvalid),
      .axi0_arready    (axi0_arready),
      .axi0_rid        (axi0_rid),
      .axi0_rdata      (axi0_rdata),
      .axi0_rresp      (axi0_rresp),
      .axi0_rlast      (axi0_rlast),
      .axi0_rvalid     (axi0_rvalid),
      .axi0_rready     (axi0_rready),
      .axi1_awid       (axi1_awid),
      .axi1_awaddr     (axi1_awaddr),
      .axi1_awlen      (axi1_awlen),
      .axi1_awsize     (axi1_awsize),
      .axi1_awburst    (axi1_awburst),
      .axi1_awlock     (axi1_awlock),
      .axi1_awcache    (axi1_awcache),
      .axi1_awprot     (axi1_awprot),
      .axi1_awqos      (axi1_awqos),
      .axi1_awvalid    (axi1_awvalid),
      .axi1_awready    (axi1_awready),
      .axi1_wdata      (axi1_wdata),
      .axi1_wstrb      (axi1_wstrb),
      .axi1_wlast      (axi1_wlast),
      .axi1_wvalid     (axi1_wvalid),
      .axi1_wready     (axi1_wready),
      .axi1_bid        (axi1_bid),
      .axi1_bresp      (axi1_bresp),
      .axi1_bvalid     (axi1_bvalid),
      .axi1_bready     (axi1_bready),
      .axi1_arid       (axi1_arid),
      .axi1_araddr     (axi1_araddr),
      .axi1_arlen      (axi1_arlen),
      .axi1_arsize     (axi1_arsize),
      .axi1_arburst    (axi1_arburst),
      .axi1_arlock     (axi1_arlock),
      .axi1_arcache    (axi1_arcache),
      .axi1_arprot     (axi1_arprot),
      .axi1_arqos      (axi1_arqos),
      .axi1_arvalid    (axi1_arvalid),
      .axi1_arready    (axi1_arready),
      .axi1_rid        (axi1_rid),
      .axi1_rdata      (axi1_rdata),
      .axi1_rresp      (axi1_rresp),
      .axi1_rlast      (axi1_rlast),
      .axi1_rvalid     (axi1_rvalid),
      .axi1_rready     (axi1_rready),
      .axi2_awid       (axi2_awid),
      .axi2_awaddr     (axi2_awaddr),
      .axi2_awlen      (axi2_awlen),
      .axi2_awsize     (axi2_awsize),
      .axi2_awburst    (axi2_awburst),
      .axi2_awlock     (axi2_awlock),
      .axi2_awcache    (axi2_awcache),
      .axi2_awprot     (axi2_awprot),
      .axi2_awqos      (axi2_awqos),
      .axi2_awvalid    (axi2_awvalid),
      .axi2_awready    (axi2_awready),
      .axi2_wdata      (axi2_wdata),
      .axi2_wstrb      (axi2_wstrb),
      .axi2_wlast      (axi2_wlast),
      .axi2_wvalid     (axi2_wvalid),
      .axi2_wready     (axi2_wready),
      .axi2_bid        (axi2_bid),
      .axi2_bresp      (axi2_bresp),
      .axi2_bvalid     (axi2_bvalid),
      .axi2_bready     (axi2_bready),
      .axi2_arid       (axi2_arid),
      .axi2_araddr     (axi2_araddr),
      .axi2_arlen      (axi2_arlen),
      .axi2_arsize     (axi2_arsize),
      .axi2_arburst    (axi2_arburst),
      .axi2_arlock     (axi2_arlock),
      .axi2_arcache    (axi2_arcache),
      .axi2_arprot     (axi2_arprot),
      .axi2_arqos      (axi2_arqos),
      .axi2_arvalid    (axi2_arvalid),
      .axi2_arready    (axi2_arready),
      .axi2_rid        (axi2_rid),
      .axi2_rdata      (axi2_rdata),
      .axi2_rresp      (axi2_rresp),
      .axi2_rlast      (axi2_rlast),
      .axi2_rvalid     (axi2_rvalid),
      .axi2_rready     (axi2_rready),
      .axi2_urgency    (axi2_urgency),
      .axi3_awid       (axi3_awid),
      .axi3_awaddr     (axi3_awaddr),
      .axi3_awlen      (axi3_awlen),
      .axi3_awsize     (axi3_awsize),
      .axi3_awburst    (axi3_awburst),
      .axi3_awlock     (axi3_awlock),
      .axi3_awcache    (axi3_awcache),
      .axi3_awprot     (axi3_awprot),
      .axi3_awqos      (axi3_awqos),
      .axi3_awvalid    (axi3_awvalid),
      .axi3_awready    (axi3_awready),
      .axi3_wdata      (axi3_wdata),
      .axi3_wstrb      (axi3_wstrb),
      .axi3_wlast      (axi3_wlast),
      .axi3_wvalid     (axi3_wvalid),
      .axi3_wready     (axi3_wready),
      .axi3_bid        (axi3_bid),
      .axi3_bresp      (axi3_bresp),
      .axi3_bvalid     (axi3_bvalid),
      .axi3_bready     (axi3_bready),
      .axi3_arid       (axi3_arid),
      .axi3_araddr     (axi3_araddr),
      .axi3_arlen      (axi3_arlen),
      .axi3_arsize     (axi3_arsize),
      .axi3_arburst    (axi3_arburst),
      .axi3_arlock     (axi3_arlock),
      .axi3_arcache    (axi3_arcache),
      .axi3_arprot     (axi3_arprot),
      .axi3_arqos      (axi3_arqos),
      .axi3_arvalid    (axi3_arvalid),
      .axi3_arready    (axi3_arready),
      .axi3_rid        (axi3_rid),
      .axi3_rdata      (axi3_rdata),
      .axi3_rresp      (axi3_rresp),
      .axi3_rlast      (axi3_rlast),
      .axi3_rvalid     (axi3_rvalid),
      .axi3_rready     (axi3_rready),
      .apb_psel        (apb_psel),
      .apb_penable     (apb_penable),
      .apb_pwrite      (apb_pwrite),
      .apb_paddr       (apb_paddr),
      .apb_pwdata      (apb_pwdata),
      .apb_pstrb       (apb_pstrb),
      .apb_pprot       (apb_pprot),
      .apb_prdata      (apb_prdata),
      .apb_pready      (apb_pready),
      .apb_pslverr     (apb_pslverr),
      .phy_cmd_valid   (phy_cmd_valid),
      .phy_cmd_op      (phy_cmd_op),
      .phy_cmd_bank    (phy_cmd_bank),
      .phy_cmd_row     (phy_cmd_row),
      .phy_cmd_col     (phy_cmd_col),
      .phy_cmd_ap      (phy_cmd_ap),
      .phy_cmd_mra     (phy_cmd_mra),
      .phy_cmd_mrop    (phy_cmd_mrop),
      .phy_wr_valid    (phy_wr_valid),
      .phy_wr_data     (phy_wr_data),
      .phy_wr_mask     (phy_wr_mask),
      .phy_rd_valid    (phy_rd_valid),
      .phy_rd_data     (phy_rd_data),
      .phy_freq_req    (phy_freq_req),
      .phy_freq_fsp    (phy_freq_fsp),
      .phy_freq_ack    (phy_freq_ack),
      .phy_upd_req     (phy_upd_req),
      .phy_upd_ack     (phy_upd_ack),
      .phy_train_req   (phy_train_req),
      .phy_train_start (phy_train_start),
      .phy_train_done  (phy_train_done),
      .phy_init_req    (phy_init_req),
      .phy_init_ack    (phy_init_ack),
      .clkm_req        (clkm_req),
      .clkm_fsp        (clkm_fsp),
      .clkm_ack        (clkm_ack),
      .irq             (irq)
  );

  // --------------------------------------------------------------------------
  // Control outputs
  // --------------------------------------------------------------------------
  // Every handshake, request and interrupt output. Payload outputs may stay
  // unknown while their valid is low, so their unknown bits are only counted.
  wire [CONTROL_W-1:0] control = {
      axi0_awready, axi0_wready, axi0_bvalid, axi0_arready, axi0_rvalid,
      axi1_awready, axi1_wready, axi1_bvalid, axi1_arready, axi1_rvalid,
      axi2_awready, axi2_wready, axi2_bvalid, axi2_arready, axi2_rvalid,
      axi3_awready, axi3_wready, axi3_bvalid, axi3_arready, axi3_rvalid, apb_pready,
      apb_pslverr, phy_cmd_valid, phy_wr_valid, phy_freq_req, phy_upd_ack,
      phy_train_start, phy_init_req, clkm_req, irq
  };
  wire [PAYLOAD_W-1:0] payload = {
      axi0_bid, axi0_bresp, axi0_rid, axi0_rdata, axi0_rresp, axi0_rlast, axi1_bid,
      axi1_bresp, axi1_rid, axi1_rdata, axi1_rresp, axi1_rlast, axi2_bid, axi2_bresp,
      axi2_rid, axi2_rdata, axi2_rresp, axi2_rlast, axi3_bid, axi3_bresp, axi3_rid,
      axi3_rdata, axi3_rresp, axi3_rlast, apb_prdata, phy_cmd_op, phy_cmd_bank,
      phy_cmd_row, phy_cmd_col, phy_cmd_ap, phy_cmd_mra, phy_cmd_mrop, phy_wr_data,
      phy_wr_mask, phy_freq_fsp, clkm_fsp
  };

  always #(PERIOD / 2) clk = ~clk;

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  integer cycle;
  integer errors;
  integer bit_index;
  integer count;

  task check_control;
    input [8*16-1:0] phase;
    begin
      if (^control === 1'bx) begin
        errors = errors + 1;
        for (bit_index = 0; bit_index < CONTROL_W; bit_index = bit_index + 1)
          if (control[bit_index] !== 1'b0 && control[bit_index] !== 1'b1)
            $display("%0t %0s: control bit %0d is %b", $time, phase, bit_index,
                     control[bit_index]);
      end
    end
  endtask

  function integer unknown_payload_bits;
    input dummy;
    begin
      unknown_payload_bits = 0;
      for (count = 0; count < PAYLOAD_W; count = count + 1)
        if (payload[count] !== 1'b0 && payload[count] !== 1'b1)
          unknown_payload_bits = unknown_payload_bits + 1;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Reset from an unknown state
  // --------------------------------------------------------------------------
  initial begin
    clk    = 1'b0;
    rst_n  = 1'b0;
    errors = 0;
    axi0_awid      = 0;
    axi0_awaddr    = 0;
    axi0_awlen     = 0;
    axi0_awsize    = 0;
    axi0_awburst   = 0;
    axi0_awlock    = 0;
    axi0_awcache   = 0;
    axi0_awprot    = 0;
    axi0_awqos     = 0;
    axi0_awvalid   = 0;
    axi0_wdata     = 0;
    axi0_wstrb     = 0;
    axi0_wlast     = 0;
    axi0_wvalid    = 0;
    axi0_bready    = 0;
    axi0_arid      = 0;
    axi0_araddr    = 0;
    axi0_arlen     = 0;
    axi0_arsize    = 0;
    axi0_arburst   = 0;
    axi0_arlock    = 0;
    axi0_arcache   = 0;
    axi0_arprot    = 0;
    axi0_arqos     = 0;
    axi0_arvalid   = 0;
    axi0_rready    = 0;
    axi1_awid      = 0;
    axi1_awaddr    = 0;
    axi1_awlen     = 0;
    axi1_awsize    = 0;
    axi1_awburst   = 0;
    axi1_awlock    = 0;
    axi1_awcache   = 0;
    axi1_awprot    = 0;
    axi1_awqos     = 0;
    axi1_awvalid   = 0;
    axi1_wdata     = 0;
    axi1_wstrb     = 0;
    axi1_wlast     = 0;
    axi1_wvalid    = 0;
    axi1_bready    = 0;
    axi1_arid      = 0;
    axi1_araddr    = 0;
    axi1_arlen     = 0;
    axi1_arsize    = 0;
    axi1_arburst   = 0;
    axi1_arlock    = 0;
    axi1_arcache   = 0;
    axi1_arprot    = 0;
    axi1_arqos     = 0;
    axi1_arvalid   = 0;
    axi1_rready    = 0;
    axi2_awid      = 0;
    axi2_awaddr    = 0;
    axi2_awlen     = 0;
    axi2_awsize    = 0;
    axi2_awburst   = 0;
    axi2_awlock    = 0;
    axi2_awcache   = 0;
    axi2_awprot    = 0;
    axi2_awqos     = 0;
    axi2_awvalid   = 0;
    axi2_wdata     = 0;
    axi2_wstrb     = 0;
    axi2_wlast     = 0;
    axi2_wvalid    = 0;
    axi2_bready    = 0;
    axi2_arid      = 0;
    axi2_araddr    = 0;
    axi2_arlen     = 0;
    axi2_arsize    = 0;
    axi2_arburst   = 0;
    axi2_arlock    = 0;
    axi2_arcache   = 0;
    axi2_arprot    = 0;
    axi2_arqos     = 0;
    axi2_arvalid   = 0;
    axi2_rready    = 0;
    axi2_urgency   = 0;
    axi3_awid      = 0;
    axi3_awaddr    = 0;
    axi3_awlen     = 0;
    axi3_awsize    = 0;
    axi3_awburst   = 0;
    axi3_awlock    = 0;
    axi3_awcache   = 0;
    axi3_awprot    = 0;
    axi3_awqos     = 0;
    axi3_awvalid   = 0;
    axi3_wdata     = 0;
    axi3_wstrb     = 0;
    axi3_wlast     = 0;
    axi3_wvalid    = 0;
    axi3_bready    = 0;
    axi3_arid      = 0;
    axi3_araddr    = 0;
    axi3_arlen     = 0;
    axi3_arsize    = 0;
    axi3_arburst   = 0;
    axi3_arlock    = 0;
    axi3_arcache   = 0;
    axi3_arprot    = 0;
    axi3_arqos     = 0;
    axi3_arvalid   = 0;
    axi3_rready    = 0;
    apb_psel       = 0;
    apb_penable    = 0;
    apb_pwrite     = 0;
    apb_paddr      = 0;
    apb_pwdata     = 0;
    apb_pstrb      = 0;
    apb_pprot      = 0;
    phy_rd_valid   = 0;
    phy_rd_data    = 0;
    phy_freq_ack   = 0;
    phy_upd_req    = 0;
    phy_train_req  = 0;
    phy_train_done = 0;
    phy_init_ack   = 0;
    clkm_ack       = 0;

    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    check_control("in reset");
    rst_n = 1'b1;

    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check_control("after reset");
    end

    $display("payload output bits unknown after reset: %0d of %0d", unknown_payload_bits(0),
             PAYLOAD_W);
    if (errors == 0) $display("PASS gate reset: %0d control output bits known for %0d cycles",
                              CONTROL_W, CHECK_CYCLES);
    else $display("FAIL gate reset: %0d cycles with unknown control outputs", errors);
    $finish;
  end
endmodule
