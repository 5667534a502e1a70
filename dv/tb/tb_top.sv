// ============================================================================
// tb_top.sv : top-level testbench harness and directed tests
// ============================================================================

module tb_top;

  import mdc_dv_pkg::*;

  localparam int NUM_CH = 2;

  // ==========================================================================
  // Signals
  // ==========================================================================
  logic clk;
  logic rst_n;
  logic [5:0]                  axi0_awid;
  logic [31:0]                 axi0_awaddr;
  logic [7:0]                  axi0_awlen;
  logic [2:0]                  axi0_awsize;
  logic [1:0]                  axi0_awburst;
  logic                        axi0_awlock;
  logic [3:0]                  axi0_awcache;
  logic [2:0]                  axi0_awprot;
  logic [3:0]                  axi0_awqos;
  logic                        axi0_awvalid;
  logic                        axi0_awready;
  logic [127:0]                axi0_wdata;
  logic [15:0]                 axi0_wstrb;
  logic                        axi0_wlast;
  logic                        axi0_wvalid;
  logic                        axi0_wready;
  logic [5:0]                  axi0_bid;
  logic [1:0]                  axi0_bresp;
  logic                        axi0_bvalid;
  logic                        axi0_bready;
  logic [5:0]                  axi0_arid;
  logic [31:0]                 axi0_araddr;
  logic [7:0]                  axi0_arlen;
  logic [2:0]                  axi0_arsize;
  logic [1:0]                  axi0_arburst;
  logic                        axi0_arlock;
  logic [3:0]                  axi0_arcache;
  logic [2:0]                  axi0_arprot;
  logic [3:0]                  axi0_arqos;
  logic                        axi0_arvalid;
  logic                        axi0_arready;
  logic [5:0]                  axi0_rid;
  logic [127:0]                axi0_rdata;
  logic [1:0]                  axi0_rresp;
  logic                        axi0_rlast;
  logic                        axi0_rvalid;
  logic                        axi0_rready;
  logic [5:0]                  axi1_awid;
  logic [31:0]                 axi1_awaddr;
  logic [7:0]                  axi1_awlen;
  logic [2:0]                  axi1_awsize;
  logic [1:0]                  axi1_awburst;
  logic                        axi1_awlock;
  logic [3:0]                  axi1_awcache;
  logic [2:0]                  axi1_awprot;
  logic [3:0]                  axi1_awqos;
  logic                        axi1_awvalid;
  logic                        axi1_awready;
  logic [255:0]                axi1_wdata;
  logic [31:0]                 axi1_wstrb;
  logic                        axi1_wlast;
  logic                        axi1_wvalid;
  logic                        axi1_wready;
  logic [5:0]                  axi1_bid;
  logic [1:0]                  axi1_bresp;
  logic                        axi1_bvalid;
  logic                        axi1_bready;
  logic [5:0]                  axi1_arid;
  logic [31:0]                 axi1_araddr;
  logic [7:0]                  axi1_arlen;
  logic [2:0]                  axi1_arsize;
  logic [1:0]                  axi1_arburst;
  logic                        axi1_arlock;
  logic [3:0]                  axi1_arcache;
  logic [2:0]                  axi1_arprot;
  logic [3:0]                  axi1_arqos;
  logic                        axi1_arvalid;
  logic                        axi1_arready;
  logic [5:0]                  axi1_rid;
  logic [255:0]                axi1_rdata;
  logic [1:0]                  axi1_rresp;
  logic                        axi1_rlast;
  logic                        axi1_rvalid;
  logic                        axi1_rready;
  logic [5:0]                  axi2_awid;
  logic [31:0]                 axi2_awaddr;
  logic [7:0]                  axi2_awlen;
  logic [2:0]                  axi2_awsize;
  logic [1:0]                  axi2_awburst;
  logic                        axi2_awlock;
  logic [3:0]                  axi2_awcache;
  logic [2:0]                  axi2_awprot;
  logic [3:0]                  axi2_awqos;
  logic                        axi2_awvalid;
  logic                        axi2_awready;
  logic [127:0]                axi2_wdata;
  logic [15:0]                 axi2_wstrb;
  logic                        axi2_wlast;
  logic                        axi2_wvalid;
  logic                        axi2_wready;
  logic [5:0]                  axi2_bid;
  logic [1:0]                  axi2_bresp;
  logic                        axi2_bvalid;
  logic                        axi2_bready;
  logic [5:0]                  axi2_arid;
  logic [31:0]                 axi2_araddr;
  logic [7:0]                  axi2_arlen;
  logic [2:0]                  axi2_arsize;
  logic [1:0]                  axi2_arburst;
  logic                        axi2_arlock;
  logic [3:0]                  axi2_arcache;
  logic [2:0]                  axi2_arprot;
  logic [3:0]                  axi2_arqos;
  logic                        axi2_arvalid;
  logic                        axi2_arready;
  logic [5:0]                  axi2_rid;
  logic [127:0]                axi2_rdata;
  logic [1:0]                  axi2_rresp;
  logic                        axi2_rlast;
  logic                        axi2_rvalid;
  logic                        axi2_rready;
  logic [1:0]                  axi2_urgency;
  logic [5:0]                  axi3_awid;
  logic [31:0]                 axi3_awaddr;
  logic [7:0]                  axi3_awlen;
  logic [2:0]                  axi3_awsize;
  logic [1:0]                  axi3_awburst;
  logic                        axi3_awlock;
  logic [3:0]                  axi3_awcache;
  logic [2:0]                  axi3_awprot;
  logic [3:0]                  axi3_awqos;
  logic                        axi3_awvalid;
  logic                        axi3_awready;
  logic [63:0]                 axi3_wdata;
  logic [7:0]                  axi3_wstrb;
  logic                        axi3_wlast;
  logic                        axi3_wvalid;
  logic                        axi3_wready;
  logic [5:0]                  axi3_bid;
  logic [1:0]                  axi3_bresp;
  logic                        axi3_bvalid;
  logic                        axi3_bready;
  logic [5:0]                  axi3_arid;
  logic [31:0]                 axi3_araddr;
  logic [7:0]                  axi3_arlen;
  logic [2:0]                  axi3_arsize;
  logic [1:0]                  axi3_arburst;
  logic                        axi3_arlock;
  logic [3:0]                  axi3_arcache;
  logic [2:0]                  axi3_arprot;
  logic [3:0]                  axi3_arqos;
  logic                        axi3_arvalid;
  logic                        axi3_arready;
  logic [5:0]                  axi3_rid;
  logic [63:0]                 axi3_rdata;
  logic [1:0]                  axi3_rresp;
  logic                        axi3_rlast;
  logic                        axi3_rvalid;
  logic                        axi3_rready;
  logic                        apb_psel;
  logic                        apb_penable;
  logic                        apb_pwrite;
  logic [11:0]                 apb_paddr;
  logic [31:0]                 apb_pwdata;
  logic [3:0]                  apb_pstrb;
  logic [2:0]                  apb_pprot;
  logic [31:0]                 apb_prdata;
  logic                        apb_pready;
  logic                        apb_pslverr;
  logic [NUM_CH-1:0]           phy_cmd_valid;
  logic [NUM_CH*5-1:0]         phy_cmd_op;
  logic [NUM_CH*4-1:0]         phy_cmd_bank;
  logic [NUM_CH*16-1:0]        phy_cmd_row;
  logic [NUM_CH*6-1:0]         phy_cmd_col;
  logic [NUM_CH-1:0]           phy_cmd_ap;
  logic [NUM_CH*8-1:0]         phy_cmd_mra;
  logic [NUM_CH*8-1:0]         phy_cmd_mrop;
  logic [NUM_CH-1:0]           phy_wr_valid;
  logic [NUM_CH*128-1:0]       phy_wr_data;
  logic [NUM_CH*16-1:0]        phy_wr_mask;
  logic [NUM_CH-1:0]           phy_rd_valid;
  logic [NUM_CH*128-1:0]       phy_rd_data;
  logic [NUM_CH-1:0]           phy_freq_req;
  logic [NUM_CH*2-1:0]         phy_freq_fsp;
  logic [NUM_CH-1:0]           phy_freq_ack;
  logic [NUM_CH-1:0]           phy_upd_req;
  logic [NUM_CH-1:0]           phy_upd_ack;
  logic [NUM_CH-1:0]           phy_train_req;
  logic [NUM_CH-1:0]           phy_train_start;
  logic [NUM_CH-1:0]           phy_train_done;
  logic                        clkm_req;
  logic [1:0]                  clkm_fsp;
  logic                        clkm_ack;
  logic                        irq;

  // ==========================================================================
  // Design
  // ==========================================================================
  mdc_top #(
      .NUM_CH(NUM_CH)
  ) u_dut (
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
      .clkm_req        (clkm_req),
      .clkm_fsp        (clkm_fsp),
      .clkm_ack        (clkm_ack),
      .irq             (irq)
  );

  // ==========================================================================
  // Clock manager, PHYs and devices
  // ==========================================================================
  mdc_clkm_model u_clkm (
      .clk     (clk),
      .rst_n   (rst_n),
      .clkm_req(clkm_req),
      .clkm_fsp(clkm_fsp),
      .clkm_ack(clkm_ack)
  );

  for (genvar c = 0; c < NUM_CH; c++) begin : g_phy
    mdc_phy_model #(
        .CH(c)
    ) u_phy (
        .clk            (clk),
        .rst_n          (rst_n),
        .phy_cmd_valid  (phy_cmd_valid[c]),
        .phy_cmd_op     (phy_cmd_op[c*5+:5]),
        .phy_cmd_bank   (phy_cmd_bank[c*4+:4]),
        .phy_cmd_row    (phy_cmd_row[c*16+:16]),
        .phy_cmd_col    (phy_cmd_col[c*6+:6]),
        .phy_cmd_ap     (phy_cmd_ap[c]),
        .phy_cmd_mra    (phy_cmd_mra[c*8+:8]),
        .phy_cmd_mrop   (phy_cmd_mrop[c*8+:8]),
        .phy_wr_valid   (phy_wr_valid[c]),
        .phy_wr_data    (phy_wr_data[c*128+:128]),
        .phy_wr_mask    (phy_wr_mask[c*16+:16]),
        .phy_rd_valid   (phy_rd_valid[c]),
        .phy_rd_data    (phy_rd_data[c*128+:128]),
        .phy_freq_req   (phy_freq_req[c]),
        .phy_freq_fsp   (phy_freq_fsp[c*2+:2]),
        .phy_freq_ack   (phy_freq_ack[c]),
        .phy_upd_req    (phy_upd_req[c]),
        .phy_upd_ack    (phy_upd_ack[c]),
        .phy_train_req  (phy_train_req[c]),
        .phy_train_start(phy_train_start[c]),
        .phy_train_done (phy_train_done[c]),
        .clkm_req       (clkm_req),
        .clkm_ack       (clkm_ack)
    );
  end

  // ==========================================================================
  // Bus masters
  // ==========================================================================
  mdc_apb_master u_apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (apb_psel),
      .penable(apb_penable),
      .pwrite (apb_pwrite),
      .paddr  (apb_paddr),
      .pwdata (apb_pwdata),
      .pstrb  (apb_pstrb),
      .pprot  (apb_pprot),
      .prdata (apb_prdata),
      .pready (apb_pready),
      .pslverr(apb_pslverr)
  );

  mdc_axi_master #(
      .DATA_W(128),
      .PORT  (0)
  ) u_axi0 (
      .clk     (clk),
      .rst_n   (rst_n),
      .awid    (axi0_awid),
      .awaddr  (axi0_awaddr),
      .awlen   (axi0_awlen),
      .awsize  (axi0_awsize),
      .awburst (axi0_awburst),
      .awlock  (axi0_awlock),
      .awcache (axi0_awcache),
      .awprot  (axi0_awprot),
      .awqos   (axi0_awqos),
      .awvalid (axi0_awvalid),
      .awready (axi0_awready),
      .wdata   (axi0_wdata),
      .wstrb   (axi0_wstrb),
      .wlast   (axi0_wlast),
      .wvalid  (axi0_wvalid),
      .wready  (axi0_wready),
      .bid     (axi0_bid),
      .bresp   (axi0_bresp),
      .bvalid  (axi0_bvalid),
      .bready  (axi0_bready),
      .arid    (axi0_arid),
      .araddr  (axi0_araddr),
      .arlen   (axi0_arlen),
      .arsize  (axi0_arsize),
      .arburst (axi0_arburst),
      .arlock  (axi0_arlock),
      .arcache (axi0_arcache),
      .arprot  (axi0_arprot),
      .arqos   (axi0_arqos),
      .arvalid (axi0_arvalid),
      .arready (axi0_arready),
      .rid     (axi0_rid),
      .rdata   (axi0_rdata),
      .rresp   (axi0_rresp),
      .rlast   (axi0_rlast),
      .rvalid  (axi0_rvalid),
      .rready  (axi0_rready)
  );

  mdc_axi_master #(
      .DATA_W(256),
      .PORT  (1)
  ) u_axi1 (
      .clk     (clk),
      .rst_n   (rst_n),
      .awid    (axi1_awid),
      .awaddr  (axi1_awaddr),
      .awlen   (axi1_awlen),
      .awsize  (axi1_awsize),
      .awburst (axi1_awburst),
      .awlock  (axi1_awlock),
      .awcache (axi1_awcache),
      .awprot  (axi1_awprot),
      .awqos   (axi1_awqos),
      .awvalid (axi1_awvalid),
      .awready (axi1_awready),
      .wdata   (axi1_wdata),
      .wstrb   (axi1_wstrb),
      .wlast   (axi1_wlast),
      .wvalid  (axi1_wvalid),
      .wready  (axi1_wready),
      .bid     (axi1_bid),
      .bresp   (axi1_bresp),
      .bvalid  (axi1_bvalid),
      .bready  (axi1_bready),
      .arid    (axi1_arid),
      .araddr  (axi1_araddr),
      .arlen   (axi1_arlen),
      .arsize  (axi1_arsize),
      .arburst (axi1_arburst),
      .arlock  (axi1_arlock),
      .arcache (axi1_arcache),
      .arprot  (axi1_arprot),
      .arqos   (axi1_arqos),
      .arvalid (axi1_arvalid),
      .arready (axi1_arready),
      .rid     (axi1_rid),
      .rdata   (axi1_rdata),
      .rresp   (axi1_rresp),
      .rlast   (axi1_rlast),
      .rvalid  (axi1_rvalid),
      .rready  (axi1_rready)
  );

  mdc_axi_master #(
      .DATA_W(128),
      .PORT  (2)
  ) u_axi2 (
      .clk     (clk),
      .rst_n   (rst_n),
      .awid    (axi2_awid),
      .awaddr  (axi2_awaddr),
      .awlen   (axi2_awlen),
      .awsize  (axi2_awsize),
      .awburst (axi2_awburst),
      .awlock  (axi2_awlock),
      .awcache (axi2_awcache),
      .awprot  (axi2_awprot),
      .awqos   (axi2_awqos),
      .awvalid (axi2_awvalid),
      .awready (axi2_awready),
      .wdata   (axi2_wdata),
      .wstrb   (axi2_wstrb),
      .wlast   (axi2_wlast),
      .wvalid  (axi2_wvalid),
      .wready  (axi2_wready),
      .bid     (axi2_bid),
      .bresp   (axi2_bresp),
      .bvalid  (axi2_bvalid),
      .bready  (axi2_bready),
      .arid    (axi2_arid),
      .araddr  (axi2_araddr),
      .arlen   (axi2_arlen),
      .arsize  (axi2_arsize),
      .arburst (axi2_arburst),
      .arlock  (axi2_arlock),
      .arcache (axi2_arcache),
      .arprot  (axi2_arprot),
      .arqos   (axi2_arqos),
      .arvalid (axi2_arvalid),
      .arready (axi2_arready),
      .rid     (axi2_rid),
      .rdata   (axi2_rdata),
      .rresp   (axi2_rresp),
      .rlast   (axi2_rlast),
      .rvalid  (axi2_rvalid),
      .rready  (axi2_rready)
  );

  mdc_axi_master #(
      .DATA_W(64),
      .PORT  (3)
  ) u_axi3 (
      .clk     (clk),
      .rst_n   (rst_n),
      .awid    (axi3_awid),
      .awaddr  (axi3_awaddr),
      .awlen   (axi3_awlen),
      .awsize  (axi3_awsize),
      .awburst (axi3_awburst),
      .awlock  (axi3_awlock),
      .awcache (axi3_awcache),
      .awprot  (axi3_awprot),
      .awqos   (axi3_awqos),
      .awvalid (axi3_awvalid),
      .awready (axi3_awready),
      .wdata   (axi3_wdata),
      .wstrb   (axi3_wstrb),
      .wlast   (axi3_wlast),
      .wvalid  (axi3_wvalid),
      .wready  (axi3_wready),
      .bid     (axi3_bid),
      .bresp   (axi3_bresp),
      .bvalid  (axi3_bvalid),
      .bready  (axi3_bready),
      .arid    (axi3_arid),
      .araddr  (axi3_araddr),
      .arlen   (axi3_arlen),
      .arsize  (axi3_arsize),
      .arburst (axi3_arburst),
      .arlock  (axi3_arlock),
      .arcache (axi3_arcache),
      .arprot  (axi3_arprot),
      .arqos   (axi3_arqos),
      .arvalid (axi3_arvalid),
      .arready (axi3_arready),
      .rid     (axi3_rid),
      .rdata   (axi3_rdata),
      .rresp   (axi3_rresp),
      .rlast   (axi3_rlast),
      .rvalid  (axi3_rvalid),
      .rready  (axi3_rready)
  );

  // ==========================================================================
  // Outputs held low in reset
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      if ({axi0_awready, axi0_wready, axi0_bvalid, axi0_arready, axi0_rvalid,
           axi1_awready, axi1_wready, axi1_bvalid, axi1_arready, axi1_rvalid,
           axi2_awready, axi2_wready, axi2_bvalid, axi2_arready, axi2_rvalid,
           axi3_awready, axi3_wready, axi3_bvalid, axi3_arready, axi3_rvalid} != '0)
        $fatal(1, "FAIL an AXI ready or valid output is high in reset");
      if (apb_pready || apb_pslverr || irq || clkm_req) $fatal(1, "FAIL an APB, irq or clkm output is high in reset");
    end
  end

  // ==========================================================================
  // Watchdog
  // ==========================================================================
  longint cycles;
  longint max_cycles;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > max_cycles) $fatal(1, "FAIL watchdog: %0d cycles", cycles);
  end

  // ==========================================================================
  // Common steps
  // ==========================================================================
  mdc_timing_set tset[MDC_NUM_FSP];
  int            seed;
  string         test_name;

  task automatic fail(string msg);
    $fatal(1, "FAIL %s: %s", test_name, msg);
  endtask

  // The short high pulse makes sure the reset starts with an edge.
  task automatic reset_dut(int length = 8);
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (length) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // Write a set into its shadow copy, commit it and read the committed copy back
  task automatic program_set(int sp, mdc_timing_set s);
    bit [11:0] shadow = REG_TSET_SHADOW + 12'(sp) * REG_TSET_STRIDE;
    bit [11:0] commit = REG_TSET_COMMIT + 12'(sp) * REG_TSET_STRIDE;
    s.pack();
    for (int w = 0; w < TSET_WORDS; w++) u_apb.write(shadow + 12'(4 * w), s.words[w]);
    u_apb.write(REG_COMMIT, 32'(1 << sp));
    for (int w = 0; w < TSET_WORDS; w++) u_apb.check(commit + 12'(4 * w), (w == TS_RSVD_WORD) ? 32'h0 : s.words[w]);
    tset[sp] = s.copy();
    for (int c = 0; c < NUM_CH; c++) dev(c).set_tset(sp, s);
  endtask

  function automatic mdc_dev_model dev(int c);
    return (c == 0) ? g_phy[0].u_phy.dev : g_phy[1].u_phy.dev;
  endfunction

  function automatic int phy_errors();
    return g_phy[0].u_phy.errors + g_phy[1].u_phy.errors;
  endfunction

  // Bring the block up on a set point without device initialization. The
  // devices are placed in that set point with its table in FSP 0.
  task automatic skip_init_start(int sp, bit bank16 = 1'b0);
    for (int c = 0; c < NUM_CH; c++) begin
      dev(c).set_active(sp);
      dev(c).preload_mr(0, tset[sp]);
      dev(c).bank16 = bank16;
    end
    u_clkm.set_point(2'(sp));
    u_apb.write(REG_CTRL, (32'(sp) << CTRL_BOOT_FSP_LSB) | (32'(bank16) << CTRL_BANK16) | (32'd1 << CTRL_SKIP_INIT));
    u_apb.write(REG_CTRL, (32'(sp) << CTRL_BOOT_FSP_LSB) | (32'(bank16) << CTRL_BANK16) | (32'd1 << CTRL_SKIP_INIT) |
                          (32'd1 << CTRL_INIT_START));
    u_apb.poll(REG_STATUS, 32'd1 << STATUS_INIT_DONE, 32'd1 << STATUS_INIT_DONE, 100);
    g_phy[0].u_phy.check_mr_at_switch = 1'b1;
    g_phy[1].u_phy.check_mr_at_switch = 1'b1;
    g_phy[0].u_phy.fsp_at_last_switch = 0;
    g_phy[1].u_phy.fsp_at_last_switch = 0;
  endtask

  // ==========================================================================
  // Port access helpers
  // ==========================================================================
  function automatic int port_bytes(int port);
    return int'(MDC_PORT_DATA_BYTES[8*port+:8]);
  endfunction

  // Write then read back a run of bytes on one port with full-width INCR
  // bursts, comparing every byte
  task automatic write_read_port(int port, bit [31:0] addr, int bytes, bit [5:0] id);
    int        width = port_bytes(port);
    int        beats = bytes / width;
    bit [7:0]  image[$];
    bit [1:0]  resp;
    bit [1:0]  rresp[$];

    for (int i = 0; i < bytes; i++) image.push_back(8'($urandom));

    case (port)
      0: begin
        bit [127:0] d[$];
        bit [15:0] s[$];
        bit [127:0] r[$];
        for (int b = 0; b < beats; b++) begin
          bit [127:0] x;
          for (int i = 0; i < width; i++) x[8*i+:8] = image[b*width+i];
          d.push_back(x);
          s.push_back('1);
        end
        u_axi0.write(id, addr, d, s, resp);
        if (resp != 2'b00) fail($sformatf("port 0 BRESP %0d", resp));
        u_axi0.read(id, addr, beats, r, rresp);
        foreach (r[b]) begin
          if (rresp[b] != 2'b00) fail($sformatf("port 0 RRESP %0d on beat %0d", rresp[b], b));
          if (r[b] != d[b]) fail($sformatf("port 0 beat %0d at %08h: %h, wrote %h", b, addr, r[b], d[b]));
        end
      end
      1: begin
        bit [255:0] d[$];
        bit [31:0] s[$];
        bit [255:0] r[$];
        for (int b = 0; b < beats; b++) begin
          bit [255:0] x;
          for (int i = 0; i < width; i++) x[8*i+:8] = image[b*width+i];
          d.push_back(x);
          s.push_back('1);
        end
        u_axi1.write(id, addr, d, s, resp);
        if (resp != 2'b00) fail($sformatf("port 1 BRESP %0d", resp));
        u_axi1.read(id, addr, beats, r, rresp);
        foreach (r[b]) begin
          if (rresp[b] != 2'b00) fail($sformatf("port 1 RRESP %0d on beat %0d", rresp[b], b));
          if (r[b] != d[b]) fail($sformatf("port 1 beat %0d at %08h: %h, wrote %h", b, addr, r[b], d[b]));
        end
      end
      2: begin
        bit [127:0] d[$];
        bit [15:0] s[$];
        bit [127:0] r[$];
        for (int b = 0; b < beats; b++) begin
          bit [127:0] x;
          for (int i = 0; i < width; i++) x[8*i+:8] = image[b*width+i];
          d.push_back(x);
          s.push_back('1);
        end
        u_axi2.write(id, addr, d, s, resp);
        if (resp != 2'b00) fail($sformatf("port 2 BRESP %0d", resp));
        u_axi2.read(id, addr, beats, r, rresp);
        foreach (r[b]) begin
          if (rresp[b] != 2'b00) fail($sformatf("port 2 RRESP %0d on beat %0d", rresp[b], b));
          if (r[b] != d[b]) fail($sformatf("port 2 beat %0d at %08h: %h, wrote %h", b, addr, r[b], d[b]));
        end
      end
      default: begin
        bit [63:0] d[$];
        bit [7:0] s[$];
        bit [63:0] r[$];
        for (int b = 0; b < beats; b++) begin
          bit [63:0] x;
          for (int i = 0; i < width; i++) x[8*i+:8] = image[b*width+i];
          d.push_back(x);
          s.push_back('1);
        end
        u_axi3.write(id, addr, d, s, resp);
        if (resp != 2'b00) fail($sformatf("port 3 BRESP %0d", resp));
        u_axi3.read(id, addr, beats, r, rresp);
        foreach (r[b]) begin
          if (rresp[b] != 2'b00) fail($sformatf("port 3 RRESP %0d on beat %0d", rresp[b], b));
          if (r[b] != d[b]) fail($sformatf("port 3 beat %0d at %08h: %h, wrote %h", b, addr, r[b], d[b]));
        end
      end
    endcase
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  // Smoke: one set at 600 MHz, skip-init start, then a write and read-back
  // of eight chunks on each port, spread over both channels
  task automatic test_smoke();
    int writes;
    program_set(0, mdc_timing_set::lpddr5_like(u_clkm.period_ps[0], 0));
    for (int c = 0; c < NUM_CH; c++) dev(c).stop_refresh_check("smoke test leaves CTRL.REF_EN at 0");
    skip_init_start(0);
    u_apb.check(REG_ID, MDC_ID_VALUE);

    for (int port = 0; port < MDC_NUM_PORTS; port++)
      write_read_port(port, 32'h0010_0000 * (port + 1) + 32'h100 * port, 256, 6'(port + 1));

    writes = g_phy[0].u_phy.writes_taken + g_phy[1].u_phy.writes_taken;
    for (int c = 0; c < NUM_CH; c++) dev(c).print_misses();
    if (writes < 4 * 8) fail($sformatf("only %0d chunk writes reached the devices", writes));
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    void'($urandom(seed));
    cycles       = 0;
    axi2_urgency = 2'd0;
    $display("tb_top: test %s, seed %0d", test_name, seed);
    reset_dut();

    case (test_name)
      "smoke": test_smoke();
      default: $fatal(1, "FAIL unknown test %s", test_name);
    endcase

    repeat (100) @(posedge clk);
    if (phy_errors() != 0) fail($sformatf("%0d PHY model errors", phy_errors()));
    for (int c = 0; c < NUM_CH; c++)
      if (dev(c).violations != 0) fail($sformatf("channel %0d: %0d device rule violations", c, dev(c).violations));
    $display("PASS %s seed %0d", test_name, seed);
    $finish;
  end

endmodule
