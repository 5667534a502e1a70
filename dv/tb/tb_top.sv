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
  logic model_rst_n;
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
  logic [NUM_CH-1:0]           phy_init_req;
  logic [NUM_CH-1:0]           phy_init_ack;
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
      .phy_init_req    (phy_init_req),
      .phy_init_ack    (phy_init_ack),
      .clkm_req        (clkm_req),
      .clkm_fsp        (clkm_fsp),
      .clkm_ack        (clkm_ack),
      .irq             (irq)
  );

  // ==========================================================================
  // Clock manager, PHYs and devices
  // ==========================================================================
  // The clock manager and the PHYs have a reset of their own, released once
  // at the start, so a reset of the block alone leaves their state.
  mdc_clkm_model u_clkm (
      .clk        (clk),
      .model_rst_n(model_rst_n),
      .rst_n      (rst_n),
      .clkm_req(clkm_req),
      .clkm_fsp(clkm_fsp),
      .clkm_ack(clkm_ack)
  );

  for (genvar c = 0; c < NUM_CH; c++) begin : g_phy
    mdc_phy_model #(
        .CH(c)
    ) u_phy (
        .clk            (clk),
        .model_rst_n    (model_rst_n),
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
        .phy_init_req   (phy_init_req[c]),
        .phy_init_ack   (phy_init_ack[c]),
        .clkm_req       (clkm_req),
        .clkm_ack       (clkm_ack)
    );
  end

  // ==========================================================================
  // Aligned all-bank refresh at the ports
  // ==========================================================================
  mdc_join_mon u_join (
      .clk            (clk),
      .rst_n          (rst_n),
      .apb_psel       (apb_psel),
      .apb_penable    (apb_penable),
      .apb_pwrite     (apb_pwrite),
      .apb_paddr      (apb_paddr),
      .apb_pwdata     (apb_pwdata),
      .apb_pstrb      (apb_pstrb),
      .apb_pready     (apb_pready),
      .apb_pslverr    (apb_pslverr),
      .phy_cmd_valid  (phy_cmd_valid),
      .phy_cmd_op     (phy_cmd_op),
      .phy_rd_valid   (phy_rd_valid),
      .phy_wr_valid   (phy_wr_valid),
      .phy_freq_req   (phy_freq_req),
      .phy_freq_ack   (phy_freq_ack),
      .phy_upd_req    (phy_upd_req),
      .phy_upd_ack    (phy_upd_ack),
      .phy_train_req  (phy_train_req),
      .phy_train_start(phy_train_start),
      .phy_train_done (phy_train_done),
      .phy_init_req   (phy_init_req),
      .phy_init_ack   (phy_init_ack),
      .clkm_req       (clkm_req),
      .clkm_ack       (clkm_ack),
      .axi_araddr     ({axi3_araddr, axi2_araddr, axi1_araddr, axi0_araddr}),
      .axi_arlen      ({axi3_arlen, axi2_arlen, axi1_arlen, axi0_arlen}),
      .axi_arsize     ({axi3_arsize, axi2_arsize, axi1_arsize, axi0_arsize}),
      .axi_arburst    ({axi3_arburst, axi2_arburst, axi1_arburst, axi0_arburst}),
      .axi_arvalid    ({axi3_arvalid, axi2_arvalid, axi1_arvalid, axi0_arvalid}),
      .axi_arready    ({axi3_arready, axi2_arready, axi1_arready, axi0_arready}),
      .axi_rvalid     ({axi3_rvalid, axi2_rvalid, axi1_rvalid, axi0_rvalid}),
      .axi_rready     ({axi3_rready, axi2_rready, axi1_rready, axi0_rready}),
      .axi_rlast      ({axi3_rlast, axi2_rlast, axi1_rlast, axi0_rlast}),
      .axi_awaddr     ({axi3_awaddr, axi2_awaddr, axi1_awaddr, axi0_awaddr}),
      .axi_awlen      ({axi3_awlen, axi2_awlen, axi1_awlen, axi0_awlen}),
      .axi_awsize     ({axi3_awsize, axi2_awsize, axi1_awsize, axi0_awsize}),
      .axi_awburst    ({axi3_awburst, axi2_awburst, axi1_awburst, axi0_awburst}),
      .axi_awvalid    ({axi3_awvalid, axi2_awvalid, axi1_awvalid, axi0_awvalid}),
      .axi_awready    ({axi3_awready, axi2_awready, axi1_awready, axi0_awready}),
      .axi_wvalid     ({axi3_wvalid, axi2_wvalid, axi1_wvalid, axi0_wvalid}),
      .axi_bvalid     ({axi3_bvalid, axi2_bvalid, axi1_bvalid, axi0_bvalid}),
      .axi_bready     ({axi3_bready, axi2_bready, axi1_bready, axi0_bready})
  );

  // ==========================================================================
  // Bus-functional masters and master selection
  // ==========================================================================
  // The task-based masters drive the ports by default. A test that runs on
  // the bus-functional masters sets vt_use_bfm before its first access.
  bit vt_use_bfm;

  logic [5:0]    s_axi0_awid;
  logic [5:0]    v_axi0_awid;
  logic [31:0]   s_axi0_awaddr;
  logic [31:0]   v_axi0_awaddr;
  logic [7:0]    s_axi0_awlen;
  logic [7:0]    v_axi0_awlen;
  logic [2:0]    s_axi0_awsize;
  logic [2:0]    v_axi0_awsize;
  logic [1:0]    s_axi0_awburst;
  logic [1:0]    v_axi0_awburst;
  logic          s_axi0_awlock;
  logic          v_axi0_awlock;
  logic [3:0]    s_axi0_awcache;
  logic [3:0]    v_axi0_awcache;
  logic [2:0]    s_axi0_awprot;
  logic [2:0]    v_axi0_awprot;
  logic [3:0]    s_axi0_awqos;
  logic [3:0]    v_axi0_awqos;
  logic          s_axi0_awvalid;
  logic          v_axi0_awvalid;
  logic [127:0]  s_axi0_wdata;
  logic [127:0]  v_axi0_wdata;
  logic [15:0]   s_axi0_wstrb;
  logic [15:0]   v_axi0_wstrb;
  logic          s_axi0_wlast;
  logic          v_axi0_wlast;
  logic          s_axi0_wvalid;
  logic          v_axi0_wvalid;
  logic          s_axi0_bready;
  logic          v_axi0_bready;
  logic [5:0]    s_axi0_arid;
  logic [5:0]    v_axi0_arid;
  logic [31:0]   s_axi0_araddr;
  logic [31:0]   v_axi0_araddr;
  logic [7:0]    s_axi0_arlen;
  logic [7:0]    v_axi0_arlen;
  logic [2:0]    s_axi0_arsize;
  logic [2:0]    v_axi0_arsize;
  logic [1:0]    s_axi0_arburst;
  logic [1:0]    v_axi0_arburst;
  logic          s_axi0_arlock;
  logic          v_axi0_arlock;
  logic [3:0]    s_axi0_arcache;
  logic [3:0]    v_axi0_arcache;
  logic [2:0]    s_axi0_arprot;
  logic [2:0]    v_axi0_arprot;
  logic [3:0]    s_axi0_arqos;
  logic [3:0]    v_axi0_arqos;
  logic          s_axi0_arvalid;
  logic          v_axi0_arvalid;
  logic          s_axi0_rready;
  logic          v_axi0_rready;
  logic          s_axi0_awready;
  logic          v_axi0_awready;
  logic          s_axi0_wready;
  logic          v_axi0_wready;
  logic [5:0]    s_axi0_bid;
  logic [5:0]    v_axi0_bid;
  logic [1:0]    s_axi0_bresp;
  logic [1:0]    v_axi0_bresp;
  logic          s_axi0_bvalid;
  logic          v_axi0_bvalid;
  logic          s_axi0_arready;
  logic          v_axi0_arready;
  logic [5:0]    s_axi0_rid;
  logic [5:0]    v_axi0_rid;
  logic [127:0]  s_axi0_rdata;
  logic [127:0]  v_axi0_rdata;
  logic [1:0]    s_axi0_rresp;
  logic [1:0]    v_axi0_rresp;
  logic          s_axi0_rlast;
  logic          v_axi0_rlast;
  logic          s_axi0_rvalid;
  logic          v_axi0_rvalid;

  assign axi0_awid     = vt_use_bfm ? v_axi0_awid : s_axi0_awid;
  assign axi0_awaddr   = vt_use_bfm ? v_axi0_awaddr : s_axi0_awaddr;
  assign axi0_awlen    = vt_use_bfm ? v_axi0_awlen : s_axi0_awlen;
  assign axi0_awsize   = vt_use_bfm ? v_axi0_awsize : s_axi0_awsize;
  assign axi0_awburst  = vt_use_bfm ? v_axi0_awburst : s_axi0_awburst;
  assign axi0_awlock   = vt_use_bfm ? v_axi0_awlock : s_axi0_awlock;
  assign axi0_awcache  = vt_use_bfm ? v_axi0_awcache : s_axi0_awcache;
  assign axi0_awprot   = vt_use_bfm ? v_axi0_awprot : s_axi0_awprot;
  assign axi0_awqos    = vt_use_bfm ? v_axi0_awqos : s_axi0_awqos;
  assign axi0_awvalid  = vt_use_bfm ? v_axi0_awvalid : s_axi0_awvalid;
  assign axi0_wdata    = vt_use_bfm ? v_axi0_wdata : s_axi0_wdata;
  assign axi0_wstrb    = vt_use_bfm ? v_axi0_wstrb : s_axi0_wstrb;
  assign axi0_wlast    = vt_use_bfm ? v_axi0_wlast : s_axi0_wlast;
  assign axi0_wvalid   = vt_use_bfm ? v_axi0_wvalid : s_axi0_wvalid;
  assign axi0_bready   = vt_use_bfm ? v_axi0_bready : s_axi0_bready;
  assign axi0_arid     = vt_use_bfm ? v_axi0_arid : s_axi0_arid;
  assign axi0_araddr   = vt_use_bfm ? v_axi0_araddr : s_axi0_araddr;
  assign axi0_arlen    = vt_use_bfm ? v_axi0_arlen : s_axi0_arlen;
  assign axi0_arsize   = vt_use_bfm ? v_axi0_arsize : s_axi0_arsize;
  assign axi0_arburst  = vt_use_bfm ? v_axi0_arburst : s_axi0_arburst;
  assign axi0_arlock   = vt_use_bfm ? v_axi0_arlock : s_axi0_arlock;
  assign axi0_arcache  = vt_use_bfm ? v_axi0_arcache : s_axi0_arcache;
  assign axi0_arprot   = vt_use_bfm ? v_axi0_arprot : s_axi0_arprot;
  assign axi0_arqos    = vt_use_bfm ? v_axi0_arqos : s_axi0_arqos;
  assign axi0_arvalid  = vt_use_bfm ? v_axi0_arvalid : s_axi0_arvalid;
  assign axi0_rready   = vt_use_bfm ? v_axi0_rready : s_axi0_rready;
  assign s_axi0_awready  = axi0_awready;
  assign v_axi0_awready  = vt_use_bfm & axi0_awready;
  assign s_axi0_wready   = axi0_wready;
  assign v_axi0_wready   = vt_use_bfm & axi0_wready;
  assign s_axi0_bid      = axi0_bid;
  assign v_axi0_bid      = axi0_bid;
  assign s_axi0_bresp    = axi0_bresp;
  assign v_axi0_bresp    = axi0_bresp;
  assign s_axi0_bvalid   = axi0_bvalid;
  assign v_axi0_bvalid   = vt_use_bfm & axi0_bvalid;
  assign s_axi0_arready  = axi0_arready;
  assign v_axi0_arready  = vt_use_bfm & axi0_arready;
  assign s_axi0_rid      = axi0_rid;
  assign v_axi0_rid      = axi0_rid;
  assign s_axi0_rdata    = axi0_rdata;
  assign v_axi0_rdata    = axi0_rdata;
  assign s_axi0_rresp    = axi0_rresp;
  assign v_axi0_rresp    = axi0_rresp;
  assign s_axi0_rlast    = axi0_rlast;
  assign v_axi0_rlast    = axi0_rlast;
  assign s_axi0_rvalid   = axi0_rvalid;
  assign v_axi0_rvalid   = vt_use_bfm & axi0_rvalid;

  mdc_axi_bfm #(
      .PORT      (0),
      .DATA_BYTES(16)
  ) u_bfm0 (
      .clk     (clk),
      .rst_n   (rst_n),
      .awid    (v_axi0_awid),
      .awaddr  (v_axi0_awaddr),
      .awlen   (v_axi0_awlen),
      .awsize  (v_axi0_awsize),
      .awburst (v_axi0_awburst),
      .awlock  (v_axi0_awlock),
      .awcache (v_axi0_awcache),
      .awprot  (v_axi0_awprot),
      .awqos   (v_axi0_awqos),
      .awvalid (v_axi0_awvalid),
      .wdata   (v_axi0_wdata),
      .wstrb   (v_axi0_wstrb),
      .wlast   (v_axi0_wlast),
      .wvalid  (v_axi0_wvalid),
      .bready  (v_axi0_bready),
      .arid    (v_axi0_arid),
      .araddr  (v_axi0_araddr),
      .arlen   (v_axi0_arlen),
      .arsize  (v_axi0_arsize),
      .arburst (v_axi0_arburst),
      .arlock  (v_axi0_arlock),
      .arcache (v_axi0_arcache),
      .arprot  (v_axi0_arprot),
      .arqos   (v_axi0_arqos),
      .arvalid (v_axi0_arvalid),
      .rready  (v_axi0_rready),
      .awready (v_axi0_awready),
      .wready  (v_axi0_wready),
      .bid     (v_axi0_bid),
      .bresp   (v_axi0_bresp),
      .bvalid  (v_axi0_bvalid),
      .arready (v_axi0_arready),
      .rid     (v_axi0_rid),
      .rdata   (v_axi0_rdata),
      .rresp   (v_axi0_rresp),
      .rlast   (v_axi0_rlast),
      .rvalid  (v_axi0_rvalid)
  );

  logic [5:0]    s_axi1_awid;
  logic [5:0]    v_axi1_awid;
  logic [31:0]   s_axi1_awaddr;
  logic [31:0]   v_axi1_awaddr;
  logic [7:0]    s_axi1_awlen;
  logic [7:0]    v_axi1_awlen;
  logic [2:0]    s_axi1_awsize;
  logic [2:0]    v_axi1_awsize;
  logic [1:0]    s_axi1_awburst;
  logic [1:0]    v_axi1_awburst;
  logic          s_axi1_awlock;
  logic          v_axi1_awlock;
  logic [3:0]    s_axi1_awcache;
  logic [3:0]    v_axi1_awcache;
  logic [2:0]    s_axi1_awprot;
  logic [2:0]    v_axi1_awprot;
  logic [3:0]    s_axi1_awqos;
  logic [3:0]    v_axi1_awqos;
  logic          s_axi1_awvalid;
  logic          v_axi1_awvalid;
  logic [255:0]  s_axi1_wdata;
  logic [255:0]  v_axi1_wdata;
  logic [31:0]   s_axi1_wstrb;
  logic [31:0]   v_axi1_wstrb;
  logic          s_axi1_wlast;
  logic          v_axi1_wlast;
  logic          s_axi1_wvalid;
  logic          v_axi1_wvalid;
  logic          s_axi1_bready;
  logic          v_axi1_bready;
  logic [5:0]    s_axi1_arid;
  logic [5:0]    v_axi1_arid;
  logic [31:0]   s_axi1_araddr;
  logic [31:0]   v_axi1_araddr;
  logic [7:0]    s_axi1_arlen;
  logic [7:0]    v_axi1_arlen;
  logic [2:0]    s_axi1_arsize;
  logic [2:0]    v_axi1_arsize;
  logic [1:0]    s_axi1_arburst;
  logic [1:0]    v_axi1_arburst;
  logic          s_axi1_arlock;
  logic          v_axi1_arlock;
  logic [3:0]    s_axi1_arcache;
  logic [3:0]    v_axi1_arcache;
  logic [2:0]    s_axi1_arprot;
  logic [2:0]    v_axi1_arprot;
  logic [3:0]    s_axi1_arqos;
  logic [3:0]    v_axi1_arqos;
  logic          s_axi1_arvalid;
  logic          v_axi1_arvalid;
  logic          s_axi1_rready;
  logic          v_axi1_rready;
  logic          s_axi1_awready;
  logic          v_axi1_awready;
  logic          s_axi1_wready;
  logic          v_axi1_wready;
  logic [5:0]    s_axi1_bid;
  logic [5:0]    v_axi1_bid;
  logic [1:0]    s_axi1_bresp;
  logic [1:0]    v_axi1_bresp;
  logic          s_axi1_bvalid;
  logic          v_axi1_bvalid;
  logic          s_axi1_arready;
  logic          v_axi1_arready;
  logic [5:0]    s_axi1_rid;
  logic [5:0]    v_axi1_rid;
  logic [255:0]  s_axi1_rdata;
  logic [255:0]  v_axi1_rdata;
  logic [1:0]    s_axi1_rresp;
  logic [1:0]    v_axi1_rresp;
  logic          s_axi1_rlast;
  logic          v_axi1_rlast;
  logic          s_axi1_rvalid;
  logic          v_axi1_rvalid;

  assign axi1_awid     = vt_use_bfm ? v_axi1_awid : s_axi1_awid;
  assign axi1_awaddr   = vt_use_bfm ? v_axi1_awaddr : s_axi1_awaddr;
  assign axi1_awlen    = vt_use_bfm ? v_axi1_awlen : s_axi1_awlen;
  assign axi1_awsize   = vt_use_bfm ? v_axi1_awsize : s_axi1_awsize;
  assign axi1_awburst  = vt_use_bfm ? v_axi1_awburst : s_axi1_awburst;
  assign axi1_awlock   = vt_use_bfm ? v_axi1_awlock : s_axi1_awlock;
  assign axi1_awcache  = vt_use_bfm ? v_axi1_awcache : s_axi1_awcache;
  assign axi1_awprot   = vt_use_bfm ? v_axi1_awprot : s_axi1_awprot;
  assign axi1_awqos    = vt_use_bfm ? v_axi1_awqos : s_axi1_awqos;
  assign axi1_awvalid  = vt_use_bfm ? v_axi1_awvalid : s_axi1_awvalid;
  assign axi1_wdata    = vt_use_bfm ? v_axi1_wdata : s_axi1_wdata;
  assign axi1_wstrb    = vt_use_bfm ? v_axi1_wstrb : s_axi1_wstrb;
  assign axi1_wlast    = vt_use_bfm ? v_axi1_wlast : s_axi1_wlast;
  assign axi1_wvalid   = vt_use_bfm ? v_axi1_wvalid : s_axi1_wvalid;
  assign axi1_bready   = vt_use_bfm ? v_axi1_bready : s_axi1_bready;
  assign axi1_arid     = vt_use_bfm ? v_axi1_arid : s_axi1_arid;
  assign axi1_araddr   = vt_use_bfm ? v_axi1_araddr : s_axi1_araddr;
  assign axi1_arlen    = vt_use_bfm ? v_axi1_arlen : s_axi1_arlen;
  assign axi1_arsize   = vt_use_bfm ? v_axi1_arsize : s_axi1_arsize;
  assign axi1_arburst  = vt_use_bfm ? v_axi1_arburst : s_axi1_arburst;
  assign axi1_arlock   = vt_use_bfm ? v_axi1_arlock : s_axi1_arlock;
  assign axi1_arcache  = vt_use_bfm ? v_axi1_arcache : s_axi1_arcache;
  assign axi1_arprot   = vt_use_bfm ? v_axi1_arprot : s_axi1_arprot;
  assign axi1_arqos    = vt_use_bfm ? v_axi1_arqos : s_axi1_arqos;
  assign axi1_arvalid  = vt_use_bfm ? v_axi1_arvalid : s_axi1_arvalid;
  assign axi1_rready   = vt_use_bfm ? v_axi1_rready : s_axi1_rready;
  assign s_axi1_awready  = axi1_awready;
  assign v_axi1_awready  = vt_use_bfm & axi1_awready;
  assign s_axi1_wready   = axi1_wready;
  assign v_axi1_wready   = vt_use_bfm & axi1_wready;
  assign s_axi1_bid      = axi1_bid;
  assign v_axi1_bid      = axi1_bid;
  assign s_axi1_bresp    = axi1_bresp;
  assign v_axi1_bresp    = axi1_bresp;
  assign s_axi1_bvalid   = axi1_bvalid;
  assign v_axi1_bvalid   = vt_use_bfm & axi1_bvalid;
  assign s_axi1_arready  = axi1_arready;
  assign v_axi1_arready  = vt_use_bfm & axi1_arready;
  assign s_axi1_rid      = axi1_rid;
  assign v_axi1_rid      = axi1_rid;
  assign s_axi1_rdata    = axi1_rdata;
  assign v_axi1_rdata    = axi1_rdata;
  assign s_axi1_rresp    = axi1_rresp;
  assign v_axi1_rresp    = axi1_rresp;
  assign s_axi1_rlast    = axi1_rlast;
  assign v_axi1_rlast    = axi1_rlast;
  assign s_axi1_rvalid   = axi1_rvalid;
  assign v_axi1_rvalid   = vt_use_bfm & axi1_rvalid;

  mdc_axi_bfm #(
      .PORT      (1),
      .DATA_BYTES(32)
  ) u_bfm1 (
      .clk     (clk),
      .rst_n   (rst_n),
      .awid    (v_axi1_awid),
      .awaddr  (v_axi1_awaddr),
      .awlen   (v_axi1_awlen),
      .awsize  (v_axi1_awsize),
      .awburst (v_axi1_awburst),
      .awlock  (v_axi1_awlock),
      .awcache (v_axi1_awcache),
      .awprot  (v_axi1_awprot),
      .awqos   (v_axi1_awqos),
      .awvalid (v_axi1_awvalid),
      .wdata   (v_axi1_wdata),
      .wstrb   (v_axi1_wstrb),
      .wlast   (v_axi1_wlast),
      .wvalid  (v_axi1_wvalid),
      .bready  (v_axi1_bready),
      .arid    (v_axi1_arid),
      .araddr  (v_axi1_araddr),
      .arlen   (v_axi1_arlen),
      .arsize  (v_axi1_arsize),
      .arburst (v_axi1_arburst),
      .arlock  (v_axi1_arlock),
      .arcache (v_axi1_arcache),
      .arprot  (v_axi1_arprot),
      .arqos   (v_axi1_arqos),
      .arvalid (v_axi1_arvalid),
      .rready  (v_axi1_rready),
      .awready (v_axi1_awready),
      .wready  (v_axi1_wready),
      .bid     (v_axi1_bid),
      .bresp   (v_axi1_bresp),
      .bvalid  (v_axi1_bvalid),
      .arready (v_axi1_arready),
      .rid     (v_axi1_rid),
      .rdata   (v_axi1_rdata),
      .rresp   (v_axi1_rresp),
      .rlast   (v_axi1_rlast),
      .rvalid  (v_axi1_rvalid)
  );

  logic [5:0]    s_axi2_awid;
  logic [5:0]    v_axi2_awid;
  logic [31:0]   s_axi2_awaddr;
  logic [31:0]   v_axi2_awaddr;
  logic [7:0]    s_axi2_awlen;
  logic [7:0]    v_axi2_awlen;
  logic [2:0]    s_axi2_awsize;
  logic [2:0]    v_axi2_awsize;
  logic [1:0]    s_axi2_awburst;
  logic [1:0]    v_axi2_awburst;
  logic          s_axi2_awlock;
  logic          v_axi2_awlock;
  logic [3:0]    s_axi2_awcache;
  logic [3:0]    v_axi2_awcache;
  logic [2:0]    s_axi2_awprot;
  logic [2:0]    v_axi2_awprot;
  logic [3:0]    s_axi2_awqos;
  logic [3:0]    v_axi2_awqos;
  logic          s_axi2_awvalid;
  logic          v_axi2_awvalid;
  logic [127:0]  s_axi2_wdata;
  logic [127:0]  v_axi2_wdata;
  logic [15:0]   s_axi2_wstrb;
  logic [15:0]   v_axi2_wstrb;
  logic          s_axi2_wlast;
  logic          v_axi2_wlast;
  logic          s_axi2_wvalid;
  logic          v_axi2_wvalid;
  logic          s_axi2_bready;
  logic          v_axi2_bready;
  logic [5:0]    s_axi2_arid;
  logic [5:0]    v_axi2_arid;
  logic [31:0]   s_axi2_araddr;
  logic [31:0]   v_axi2_araddr;
  logic [7:0]    s_axi2_arlen;
  logic [7:0]    v_axi2_arlen;
  logic [2:0]    s_axi2_arsize;
  logic [2:0]    v_axi2_arsize;
  logic [1:0]    s_axi2_arburst;
  logic [1:0]    v_axi2_arburst;
  logic          s_axi2_arlock;
  logic          v_axi2_arlock;
  logic [3:0]    s_axi2_arcache;
  logic [3:0]    v_axi2_arcache;
  logic [2:0]    s_axi2_arprot;
  logic [2:0]    v_axi2_arprot;
  logic [3:0]    s_axi2_arqos;
  logic [3:0]    v_axi2_arqos;
  logic          s_axi2_arvalid;
  logic          v_axi2_arvalid;
  logic          s_axi2_rready;
  logic          v_axi2_rready;
  logic          s_axi2_awready;
  logic          v_axi2_awready;
  logic          s_axi2_wready;
  logic          v_axi2_wready;
  logic [5:0]    s_axi2_bid;
  logic [5:0]    v_axi2_bid;
  logic [1:0]    s_axi2_bresp;
  logic [1:0]    v_axi2_bresp;
  logic          s_axi2_bvalid;
  logic          v_axi2_bvalid;
  logic          s_axi2_arready;
  logic          v_axi2_arready;
  logic [5:0]    s_axi2_rid;
  logic [5:0]    v_axi2_rid;
  logic [127:0]  s_axi2_rdata;
  logic [127:0]  v_axi2_rdata;
  logic [1:0]    s_axi2_rresp;
  logic [1:0]    v_axi2_rresp;
  logic          s_axi2_rlast;
  logic          v_axi2_rlast;
  logic          s_axi2_rvalid;
  logic          v_axi2_rvalid;

  assign axi2_awid     = vt_use_bfm ? v_axi2_awid : s_axi2_awid;
  assign axi2_awaddr   = vt_use_bfm ? v_axi2_awaddr : s_axi2_awaddr;
  assign axi2_awlen    = vt_use_bfm ? v_axi2_awlen : s_axi2_awlen;
  assign axi2_awsize   = vt_use_bfm ? v_axi2_awsize : s_axi2_awsize;
  assign axi2_awburst  = vt_use_bfm ? v_axi2_awburst : s_axi2_awburst;
  assign axi2_awlock   = vt_use_bfm ? v_axi2_awlock : s_axi2_awlock;
  assign axi2_awcache  = vt_use_bfm ? v_axi2_awcache : s_axi2_awcache;
  assign axi2_awprot   = vt_use_bfm ? v_axi2_awprot : s_axi2_awprot;
  assign axi2_awqos    = vt_use_bfm ? v_axi2_awqos : s_axi2_awqos;
  assign axi2_awvalid  = vt_use_bfm ? v_axi2_awvalid : s_axi2_awvalid;
  assign axi2_wdata    = vt_use_bfm ? v_axi2_wdata : s_axi2_wdata;
  assign axi2_wstrb    = vt_use_bfm ? v_axi2_wstrb : s_axi2_wstrb;
  assign axi2_wlast    = vt_use_bfm ? v_axi2_wlast : s_axi2_wlast;
  assign axi2_wvalid   = vt_use_bfm ? v_axi2_wvalid : s_axi2_wvalid;
  assign axi2_bready   = vt_use_bfm ? v_axi2_bready : s_axi2_bready;
  assign axi2_arid     = vt_use_bfm ? v_axi2_arid : s_axi2_arid;
  assign axi2_araddr   = vt_use_bfm ? v_axi2_araddr : s_axi2_araddr;
  assign axi2_arlen    = vt_use_bfm ? v_axi2_arlen : s_axi2_arlen;
  assign axi2_arsize   = vt_use_bfm ? v_axi2_arsize : s_axi2_arsize;
  assign axi2_arburst  = vt_use_bfm ? v_axi2_arburst : s_axi2_arburst;
  assign axi2_arlock   = vt_use_bfm ? v_axi2_arlock : s_axi2_arlock;
  assign axi2_arcache  = vt_use_bfm ? v_axi2_arcache : s_axi2_arcache;
  assign axi2_arprot   = vt_use_bfm ? v_axi2_arprot : s_axi2_arprot;
  assign axi2_arqos    = vt_use_bfm ? v_axi2_arqos : s_axi2_arqos;
  assign axi2_arvalid  = vt_use_bfm ? v_axi2_arvalid : s_axi2_arvalid;
  assign axi2_rready   = vt_use_bfm ? v_axi2_rready : s_axi2_rready;
  assign s_axi2_awready  = axi2_awready;
  assign v_axi2_awready  = vt_use_bfm & axi2_awready;
  assign s_axi2_wready   = axi2_wready;
  assign v_axi2_wready   = vt_use_bfm & axi2_wready;
  assign s_axi2_bid      = axi2_bid;
  assign v_axi2_bid      = axi2_bid;
  assign s_axi2_bresp    = axi2_bresp;
  assign v_axi2_bresp    = axi2_bresp;
  assign s_axi2_bvalid   = axi2_bvalid;
  assign v_axi2_bvalid   = vt_use_bfm & axi2_bvalid;
  assign s_axi2_arready  = axi2_arready;
  assign v_axi2_arready  = vt_use_bfm & axi2_arready;
  assign s_axi2_rid      = axi2_rid;
  assign v_axi2_rid      = axi2_rid;
  assign s_axi2_rdata    = axi2_rdata;
  assign v_axi2_rdata    = axi2_rdata;
  assign s_axi2_rresp    = axi2_rresp;
  assign v_axi2_rresp    = axi2_rresp;
  assign s_axi2_rlast    = axi2_rlast;
  assign v_axi2_rlast    = axi2_rlast;
  assign s_axi2_rvalid   = axi2_rvalid;
  assign v_axi2_rvalid   = vt_use_bfm & axi2_rvalid;

  mdc_axi_bfm #(
      .PORT      (2),
      .DATA_BYTES(16)
  ) u_bfm2 (
      .clk     (clk),
      .rst_n   (rst_n),
      .awid    (v_axi2_awid),
      .awaddr  (v_axi2_awaddr),
      .awlen   (v_axi2_awlen),
      .awsize  (v_axi2_awsize),
      .awburst (v_axi2_awburst),
      .awlock  (v_axi2_awlock),
      .awcache (v_axi2_awcache),
      .awprot  (v_axi2_awprot),
      .awqos   (v_axi2_awqos),
      .awvalid (v_axi2_awvalid),
      .wdata   (v_axi2_wdata),
      .wstrb   (v_axi2_wstrb),
      .wlast   (v_axi2_wlast),
      .wvalid  (v_axi2_wvalid),
      .bready  (v_axi2_bready),
      .arid    (v_axi2_arid),
      .araddr  (v_axi2_araddr),
      .arlen   (v_axi2_arlen),
      .arsize  (v_axi2_arsize),
      .arburst (v_axi2_arburst),
      .arlock  (v_axi2_arlock),
      .arcache (v_axi2_arcache),
      .arprot  (v_axi2_arprot),
      .arqos   (v_axi2_arqos),
      .arvalid (v_axi2_arvalid),
      .rready  (v_axi2_rready),
      .awready (v_axi2_awready),
      .wready  (v_axi2_wready),
      .bid     (v_axi2_bid),
      .bresp   (v_axi2_bresp),
      .bvalid  (v_axi2_bvalid),
      .arready (v_axi2_arready),
      .rid     (v_axi2_rid),
      .rdata   (v_axi2_rdata),
      .rresp   (v_axi2_rresp),
      .rlast   (v_axi2_rlast),
      .rvalid  (v_axi2_rvalid)
  );

  logic [5:0]    s_axi3_awid;
  logic [5:0]    v_axi3_awid;
  logic [31:0]   s_axi3_awaddr;
  logic [31:0]   v_axi3_awaddr;
  logic [7:0]    s_axi3_awlen;
  logic [7:0]    v_axi3_awlen;
  logic [2:0]    s_axi3_awsize;
  logic [2:0]    v_axi3_awsize;
  logic [1:0]    s_axi3_awburst;
  logic [1:0]    v_axi3_awburst;
  logic          s_axi3_awlock;
  logic          v_axi3_awlock;
  logic [3:0]    s_axi3_awcache;
  logic [3:0]    v_axi3_awcache;
  logic [2:0]    s_axi3_awprot;
  logic [2:0]    v_axi3_awprot;
  logic [3:0]    s_axi3_awqos;
  logic [3:0]    v_axi3_awqos;
  logic          s_axi3_awvalid;
  logic          v_axi3_awvalid;
  logic [63:0]   s_axi3_wdata;
  logic [63:0]   v_axi3_wdata;
  logic [7:0]    s_axi3_wstrb;
  logic [7:0]    v_axi3_wstrb;
  logic          s_axi3_wlast;
  logic          v_axi3_wlast;
  logic          s_axi3_wvalid;
  logic          v_axi3_wvalid;
  logic          s_axi3_bready;
  logic          v_axi3_bready;
  logic [5:0]    s_axi3_arid;
  logic [5:0]    v_axi3_arid;
  logic [31:0]   s_axi3_araddr;
  logic [31:0]   v_axi3_araddr;
  logic [7:0]    s_axi3_arlen;
  logic [7:0]    v_axi3_arlen;
  logic [2:0]    s_axi3_arsize;
  logic [2:0]    v_axi3_arsize;
  logic [1:0]    s_axi3_arburst;
  logic [1:0]    v_axi3_arburst;
  logic          s_axi3_arlock;
  logic          v_axi3_arlock;
  logic [3:0]    s_axi3_arcache;
  logic [3:0]    v_axi3_arcache;
  logic [2:0]    s_axi3_arprot;
  logic [2:0]    v_axi3_arprot;
  logic [3:0]    s_axi3_arqos;
  logic [3:0]    v_axi3_arqos;
  logic          s_axi3_arvalid;
  logic          v_axi3_arvalid;
  logic          s_axi3_rready;
  logic          v_axi3_rready;
  logic          s_axi3_awready;
  logic          v_axi3_awready;
  logic          s_axi3_wready;
  logic          v_axi3_wready;
  logic [5:0]    s_axi3_bid;
  logic [5:0]    v_axi3_bid;
  logic [1:0]    s_axi3_bresp;
  logic [1:0]    v_axi3_bresp;
  logic          s_axi3_bvalid;
  logic          v_axi3_bvalid;
  logic          s_axi3_arready;
  logic          v_axi3_arready;
  logic [5:0]    s_axi3_rid;
  logic [5:0]    v_axi3_rid;
  logic [63:0]   s_axi3_rdata;
  logic [63:0]   v_axi3_rdata;
  logic [1:0]    s_axi3_rresp;
  logic [1:0]    v_axi3_rresp;
  logic          s_axi3_rlast;
  logic          v_axi3_rlast;
  logic          s_axi3_rvalid;
  logic          v_axi3_rvalid;

  assign axi3_awid     = vt_use_bfm ? v_axi3_awid : s_axi3_awid;
  assign axi3_awaddr   = vt_use_bfm ? v_axi3_awaddr : s_axi3_awaddr;
  assign axi3_awlen    = vt_use_bfm ? v_axi3_awlen : s_axi3_awlen;
  assign axi3_awsize   = vt_use_bfm ? v_axi3_awsize : s_axi3_awsize;
  assign axi3_awburst  = vt_use_bfm ? v_axi3_awburst : s_axi3_awburst;
  assign axi3_awlock   = vt_use_bfm ? v_axi3_awlock : s_axi3_awlock;
  assign axi3_awcache  = vt_use_bfm ? v_axi3_awcache : s_axi3_awcache;
  assign axi3_awprot   = vt_use_bfm ? v_axi3_awprot : s_axi3_awprot;
  assign axi3_awqos    = vt_use_bfm ? v_axi3_awqos : s_axi3_awqos;
  assign axi3_awvalid  = vt_use_bfm ? v_axi3_awvalid : s_axi3_awvalid;
  assign axi3_wdata    = vt_use_bfm ? v_axi3_wdata : s_axi3_wdata;
  assign axi3_wstrb    = vt_use_bfm ? v_axi3_wstrb : s_axi3_wstrb;
  assign axi3_wlast    = vt_use_bfm ? v_axi3_wlast : s_axi3_wlast;
  assign axi3_wvalid   = vt_use_bfm ? v_axi3_wvalid : s_axi3_wvalid;
  assign axi3_bready   = vt_use_bfm ? v_axi3_bready : s_axi3_bready;
  assign axi3_arid     = vt_use_bfm ? v_axi3_arid : s_axi3_arid;
  assign axi3_araddr   = vt_use_bfm ? v_axi3_araddr : s_axi3_araddr;
  assign axi3_arlen    = vt_use_bfm ? v_axi3_arlen : s_axi3_arlen;
  assign axi3_arsize   = vt_use_bfm ? v_axi3_arsize : s_axi3_arsize;
  assign axi3_arburst  = vt_use_bfm ? v_axi3_arburst : s_axi3_arburst;
  assign axi3_arlock   = vt_use_bfm ? v_axi3_arlock : s_axi3_arlock;
  assign axi3_arcache  = vt_use_bfm ? v_axi3_arcache : s_axi3_arcache;
  assign axi3_arprot   = vt_use_bfm ? v_axi3_arprot : s_axi3_arprot;
  assign axi3_arqos    = vt_use_bfm ? v_axi3_arqos : s_axi3_arqos;
  assign axi3_arvalid  = vt_use_bfm ? v_axi3_arvalid : s_axi3_arvalid;
  assign axi3_rready   = vt_use_bfm ? v_axi3_rready : s_axi3_rready;
  assign s_axi3_awready  = axi3_awready;
  assign v_axi3_awready  = vt_use_bfm & axi3_awready;
  assign s_axi3_wready   = axi3_wready;
  assign v_axi3_wready   = vt_use_bfm & axi3_wready;
  assign s_axi3_bid      = axi3_bid;
  assign v_axi3_bid      = axi3_bid;
  assign s_axi3_bresp    = axi3_bresp;
  assign v_axi3_bresp    = axi3_bresp;
  assign s_axi3_bvalid   = axi3_bvalid;
  assign v_axi3_bvalid   = vt_use_bfm & axi3_bvalid;
  assign s_axi3_arready  = axi3_arready;
  assign v_axi3_arready  = vt_use_bfm & axi3_arready;
  assign s_axi3_rid      = axi3_rid;
  assign v_axi3_rid      = axi3_rid;
  assign s_axi3_rdata    = axi3_rdata;
  assign v_axi3_rdata    = axi3_rdata;
  assign s_axi3_rresp    = axi3_rresp;
  assign v_axi3_rresp    = axi3_rresp;
  assign s_axi3_rlast    = axi3_rlast;
  assign v_axi3_rlast    = axi3_rlast;
  assign s_axi3_rvalid   = axi3_rvalid;
  assign v_axi3_rvalid   = vt_use_bfm & axi3_rvalid;

  mdc_axi_bfm #(
      .PORT      (3),
      .DATA_BYTES(8)
  ) u_bfm3 (
      .clk     (clk),
      .rst_n   (rst_n),
      .awid    (v_axi3_awid),
      .awaddr  (v_axi3_awaddr),
      .awlen   (v_axi3_awlen),
      .awsize  (v_axi3_awsize),
      .awburst (v_axi3_awburst),
      .awlock  (v_axi3_awlock),
      .awcache (v_axi3_awcache),
      .awprot  (v_axi3_awprot),
      .awqos   (v_axi3_awqos),
      .awvalid (v_axi3_awvalid),
      .wdata   (v_axi3_wdata),
      .wstrb   (v_axi3_wstrb),
      .wlast   (v_axi3_wlast),
      .wvalid  (v_axi3_wvalid),
      .bready  (v_axi3_bready),
      .arid    (v_axi3_arid),
      .araddr  (v_axi3_araddr),
      .arlen   (v_axi3_arlen),
      .arsize  (v_axi3_arsize),
      .arburst (v_axi3_arburst),
      .arlock  (v_axi3_arlock),
      .arcache (v_axi3_arcache),
      .arprot  (v_axi3_arprot),
      .arqos   (v_axi3_arqos),
      .arvalid (v_axi3_arvalid),
      .rready  (v_axi3_rready),
      .awready (v_axi3_awready),
      .wready  (v_axi3_wready),
      .bid     (v_axi3_bid),
      .bresp   (v_axi3_bresp),
      .bvalid  (v_axi3_bvalid),
      .arready (v_axi3_arready),
      .rid     (v_axi3_rid),
      .rdata   (v_axi3_rdata),
      .rresp   (v_axi3_rresp),
      .rlast   (v_axi3_rlast),
      .rvalid  (v_axi3_rvalid)
  );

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
      .awid    (s_axi0_awid),
      .awaddr  (s_axi0_awaddr),
      .awlen   (s_axi0_awlen),
      .awsize  (s_axi0_awsize),
      .awburst (s_axi0_awburst),
      .awlock  (s_axi0_awlock),
      .awcache (s_axi0_awcache),
      .awprot  (s_axi0_awprot),
      .awqos   (s_axi0_awqos),
      .awvalid (s_axi0_awvalid),
      .awready (s_axi0_awready),
      .wdata   (s_axi0_wdata),
      .wstrb   (s_axi0_wstrb),
      .wlast   (s_axi0_wlast),
      .wvalid  (s_axi0_wvalid),
      .wready  (s_axi0_wready),
      .bid     (s_axi0_bid),
      .bresp   (s_axi0_bresp),
      .bvalid  (s_axi0_bvalid),
      .bready  (s_axi0_bready),
      .arid    (s_axi0_arid),
      .araddr  (s_axi0_araddr),
      .arlen   (s_axi0_arlen),
      .arsize  (s_axi0_arsize),
      .arburst (s_axi0_arburst),
      .arlock  (s_axi0_arlock),
      .arcache (s_axi0_arcache),
      .arprot  (s_axi0_arprot),
      .arqos   (s_axi0_arqos),
      .arvalid (s_axi0_arvalid),
      .arready (s_axi0_arready),
      .rid     (s_axi0_rid),
      .rdata   (s_axi0_rdata),
      .rresp   (s_axi0_rresp),
      .rlast   (s_axi0_rlast),
      .rvalid  (s_axi0_rvalid),
      .rready  (s_axi0_rready)
  );

  mdc_axi_master #(
      .DATA_W(256),
      .PORT  (1)
  ) u_axi1 (
      .clk     (clk),
      .rst_n   (rst_n),
      .awid    (s_axi1_awid),
      .awaddr  (s_axi1_awaddr),
      .awlen   (s_axi1_awlen),
      .awsize  (s_axi1_awsize),
      .awburst (s_axi1_awburst),
      .awlock  (s_axi1_awlock),
      .awcache (s_axi1_awcache),
      .awprot  (s_axi1_awprot),
      .awqos   (s_axi1_awqos),
      .awvalid (s_axi1_awvalid),
      .awready (s_axi1_awready),
      .wdata   (s_axi1_wdata),
      .wstrb   (s_axi1_wstrb),
      .wlast   (s_axi1_wlast),
      .wvalid  (s_axi1_wvalid),
      .wready  (s_axi1_wready),
      .bid     (s_axi1_bid),
      .bresp   (s_axi1_bresp),
      .bvalid  (s_axi1_bvalid),
      .bready  (s_axi1_bready),
      .arid    (s_axi1_arid),
      .araddr  (s_axi1_araddr),
      .arlen   (s_axi1_arlen),
      .arsize  (s_axi1_arsize),
      .arburst (s_axi1_arburst),
      .arlock  (s_axi1_arlock),
      .arcache (s_axi1_arcache),
      .arprot  (s_axi1_arprot),
      .arqos   (s_axi1_arqos),
      .arvalid (s_axi1_arvalid),
      .arready (s_axi1_arready),
      .rid     (s_axi1_rid),
      .rdata   (s_axi1_rdata),
      .rresp   (s_axi1_rresp),
      .rlast   (s_axi1_rlast),
      .rvalid  (s_axi1_rvalid),
      .rready  (s_axi1_rready)
  );

  mdc_axi_master #(
      .DATA_W(128),
      .PORT  (2)
  ) u_axi2 (
      .clk     (clk),
      .rst_n   (rst_n),
      .awid    (s_axi2_awid),
      .awaddr  (s_axi2_awaddr),
      .awlen   (s_axi2_awlen),
      .awsize  (s_axi2_awsize),
      .awburst (s_axi2_awburst),
      .awlock  (s_axi2_awlock),
      .awcache (s_axi2_awcache),
      .awprot  (s_axi2_awprot),
      .awqos   (s_axi2_awqos),
      .awvalid (s_axi2_awvalid),
      .awready (s_axi2_awready),
      .wdata   (s_axi2_wdata),
      .wstrb   (s_axi2_wstrb),
      .wlast   (s_axi2_wlast),
      .wvalid  (s_axi2_wvalid),
      .wready  (s_axi2_wready),
      .bid     (s_axi2_bid),
      .bresp   (s_axi2_bresp),
      .bvalid  (s_axi2_bvalid),
      .bready  (s_axi2_bready),
      .arid    (s_axi2_arid),
      .araddr  (s_axi2_araddr),
      .arlen   (s_axi2_arlen),
      .arsize  (s_axi2_arsize),
      .arburst (s_axi2_arburst),
      .arlock  (s_axi2_arlock),
      .arcache (s_axi2_arcache),
      .arprot  (s_axi2_arprot),
      .arqos   (s_axi2_arqos),
      .arvalid (s_axi2_arvalid),
      .arready (s_axi2_arready),
      .rid     (s_axi2_rid),
      .rdata   (s_axi2_rdata),
      .rresp   (s_axi2_rresp),
      .rlast   (s_axi2_rlast),
      .rvalid  (s_axi2_rvalid),
      .rready  (s_axi2_rready)
  );

  mdc_axi_master #(
      .DATA_W(64),
      .PORT  (3)
  ) u_axi3 (
      .clk     (clk),
      .rst_n   (rst_n),
      .awid    (s_axi3_awid),
      .awaddr  (s_axi3_awaddr),
      .awlen   (s_axi3_awlen),
      .awsize  (s_axi3_awsize),
      .awburst (s_axi3_awburst),
      .awlock  (s_axi3_awlock),
      .awcache (s_axi3_awcache),
      .awprot  (s_axi3_awprot),
      .awqos   (s_axi3_awqos),
      .awvalid (s_axi3_awvalid),
      .awready (s_axi3_awready),
      .wdata   (s_axi3_wdata),
      .wstrb   (s_axi3_wstrb),
      .wlast   (s_axi3_wlast),
      .wvalid  (s_axi3_wvalid),
      .wready  (s_axi3_wready),
      .bid     (s_axi3_bid),
      .bresp   (s_axi3_bresp),
      .bvalid  (s_axi3_bvalid),
      .bready  (s_axi3_bready),
      .arid    (s_axi3_arid),
      .araddr  (s_axi3_araddr),
      .arlen   (s_axi3_arlen),
      .arsize  (s_axi3_arsize),
      .arburst (s_axi3_arburst),
      .arlock  (s_axi3_arlock),
      .arcache (s_axi3_arcache),
      .arprot  (s_axi3_arprot),
      .arqos   (s_axi3_arqos),
      .arvalid (s_axi3_arvalid),
      .arready (s_axi3_arready),
      .rid     (s_axi3_rid),
      .rdata   (s_axi3_rdata),
      .rresp   (s_axi3_rresp),
      .rlast   (s_axi3_rlast),
      .rvalid  (s_axi3_rvalid),
      .rready  (s_axi3_rready)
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
  // Each test sets its own cycle limit from what it runs, so that a test
  // that stops making progress fails here long before the wall-clock limit
  // of the test runner. +max_cycles=N overrides it.
  longint cycles;
  longint max_cycles;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > max_cycles) begin
      $display("FAIL %s: cycle watchdog, not finished after %0d cycles (limit %0d)", test_name, cycles, max_cycles);
      $fatal(1, "%s: cycle watchdog", test_name);
    end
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

  // The short high pulse makes sure the reset starts with an edge. The
  // models leave their own reset with the block at the start of the run.
  task automatic reset_dut(int length = 8);
    rst_n       = 1'b1;
    model_rst_n = 1'b1;
    #1;
    rst_n       = 1'b0;
    model_rst_n = 1'b0;
    repeat (length) @(posedge clk);
    rst_n       <= 1'b1;
    model_rst_n <= 1'b1;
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
  // Bus-functional tests
  // ==========================================================================
  `include "mdc_tests.svh"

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
    u_join.set_models(dev(0), dev(1));
    reset_dut();

    case (test_name)
      "smoke": test_smoke();
      default: begin
        bit found;
        vt_run(test_name, found);
        if (!found) $fatal(1, "FAIL unknown test %s", test_name);
      end
    endcase

    repeat (100) @(posedge clk);
    if (u_join.finish() != 0) fail("aligned all-bank refresh split");
    if (phy_errors() != 0) fail($sformatf("%0d PHY model errors", phy_errors()));
    for (int c = 0; c < NUM_CH; c++)
      if (dev(c).violations != 0) fail($sformatf("channel %0d: %0d device rule violations", c, dev(c).violations));
    $display("PASS %s seed %0d, %0d cycles", test_name, seed, cycles);
    $finish;
  end

endmodule
