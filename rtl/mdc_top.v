// ============================================================================
// mdc_top.v : Mamey-DMC two-channel memory controller top level
// ============================================================================

module mdc_top #(
    parameter NUM_CH = 2
) (
    input  wire                     clk,
    input  wire                     rst_n,

    // ------------------------------------------------------------------------
    // AXI port 0, CPU cluster, 128 bits
    // ------------------------------------------------------------------------
    input  wire [5:0]               axi0_awid,
    input  wire [31:0]              axi0_awaddr,
    input  wire [7:0]               axi0_awlen,
    input  wire [2:0]               axi0_awsize,
    input  wire [1:0]               axi0_awburst,
    input  wire                     axi0_awlock,
    input  wire [3:0]               axi0_awcache,
    input  wire [2:0]               axi0_awprot,
    input  wire [3:0]               axi0_awqos,
    input  wire                     axi0_awvalid,
    output wire                     axi0_awready,
    input  wire [127:0]             axi0_wdata,
    input  wire [15:0]              axi0_wstrb,
    input  wire                     axi0_wlast,
    input  wire                     axi0_wvalid,
    output wire                     axi0_wready,
    output wire [5:0]               axi0_bid,
    output wire [1:0]               axi0_bresp,
    output wire                     axi0_bvalid,
    input  wire                     axi0_bready,
    input  wire [5:0]               axi0_arid,
    input  wire [31:0]              axi0_araddr,
    input  wire [7:0]               axi0_arlen,
    input  wire [2:0]               axi0_arsize,
    input  wire [1:0]               axi0_arburst,
    input  wire                     axi0_arlock,
    input  wire [3:0]               axi0_arcache,
    input  wire [2:0]               axi0_arprot,
    input  wire [3:0]               axi0_arqos,
    input  wire                     axi0_arvalid,
    output wire                     axi0_arready,
    output wire [5:0]               axi0_rid,
    output wire [127:0]             axi0_rdata,
    output wire [1:0]               axi0_rresp,
    output wire                     axi0_rlast,
    output wire                     axi0_rvalid,
    input  wire                     axi0_rready,

    // ------------------------------------------------------------------------
    // AXI port 1, NPU, 256 bits
    // ------------------------------------------------------------------------
    input  wire [5:0]               axi1_awid,
    input  wire [31:0]              axi1_awaddr,
    input  wire [7:0]               axi1_awlen,
    input  wire [2:0]               axi1_awsize,
    input  wire [1:0]               axi1_awburst,
    input  wire                     axi1_awlock,
    input  wire [3:0]               axi1_awcache,
    input  wire [2:0]               axi1_awprot,
    input  wire [3:0]               axi1_awqos,
    input  wire                     axi1_awvalid,
    output wire                     axi1_awready,
    input  wire [255:0]             axi1_wdata,
    input  wire [31:0]              axi1_wstrb,
    input  wire                     axi1_wlast,
    input  wire                     axi1_wvalid,
    output wire                     axi1_wready,
    output wire [5:0]               axi1_bid,
    output wire [1:0]               axi1_bresp,
    output wire                     axi1_bvalid,
    input  wire                     axi1_bready,
    input  wire [5:0]               axi1_arid,
    input  wire [31:0]              axi1_araddr,
    input  wire [7:0]               axi1_arlen,
    input  wire [2:0]               axi1_arsize,
    input  wire [1:0]               axi1_arburst,
    input  wire                     axi1_arlock,
    input  wire [3:0]               axi1_arcache,
    input  wire [2:0]               axi1_arprot,
    input  wire [3:0]               axi1_arqos,
    input  wire                     axi1_arvalid,
    output wire                     axi1_arready,
    output wire [5:0]               axi1_rid,
    output wire [255:0]             axi1_rdata,
    output wire [1:0]               axi1_rresp,
    output wire                     axi1_rlast,
    output wire                     axi1_rvalid,
    input  wire                     axi1_rready,

    // ------------------------------------------------------------------------
    // AXI port 2, camera and display, 128 bits
    // ------------------------------------------------------------------------
    input  wire [5:0]               axi2_awid,
    input  wire [31:0]              axi2_awaddr,
    input  wire [7:0]               axi2_awlen,
    input  wire [2:0]               axi2_awsize,
    input  wire [1:0]               axi2_awburst,
    input  wire                     axi2_awlock,
    input  wire [3:0]               axi2_awcache,
    input  wire [2:0]               axi2_awprot,
    input  wire [3:0]               axi2_awqos,
    input  wire                     axi2_awvalid,
    output wire                     axi2_awready,
    input  wire [127:0]             axi2_wdata,
    input  wire [15:0]              axi2_wstrb,
    input  wire                     axi2_wlast,
    input  wire                     axi2_wvalid,
    output wire                     axi2_wready,
    output wire [5:0]               axi2_bid,
    output wire [1:0]               axi2_bresp,
    output wire                     axi2_bvalid,
    input  wire                     axi2_bready,
    input  wire [5:0]               axi2_arid,
    input  wire [31:0]              axi2_araddr,
    input  wire [7:0]               axi2_arlen,
    input  wire [2:0]               axi2_arsize,
    input  wire [1:0]               axi2_arburst,
    input  wire                     axi2_arlock,
    input  wire [3:0]               axi2_arcache,
    input  wire [2:0]               axi2_arprot,
    input  wire [3:0]               axi2_arqos,
    input  wire                     axi2_arvalid,
    output wire                     axi2_arready,
    output wire [5:0]               axi2_rid,
    output wire [127:0]             axi2_rdata,
    output wire [1:0]               axi2_rresp,
    output wire                     axi2_rlast,
    output wire                     axi2_rvalid,
    input  wire                     axi2_rready,
    input  wire [1:0]               axi2_urgency,

    // ------------------------------------------------------------------------
    // AXI port 3, audio island, 64 bits
    // ------------------------------------------------------------------------
    input  wire [5:0]               axi3_awid,
    input  wire [31:0]              axi3_awaddr,
    input  wire [7:0]               axi3_awlen,
    input  wire [2:0]               axi3_awsize,
    input  wire [1:0]               axi3_awburst,
    input  wire                     axi3_awlock,
    input  wire [3:0]               axi3_awcache,
    input  wire [2:0]               axi3_awprot,
    input  wire [3:0]               axi3_awqos,
    input  wire                     axi3_awvalid,
    output wire                     axi3_awready,
    input  wire [63:0]              axi3_wdata,
    input  wire [7:0]               axi3_wstrb,
    input  wire                     axi3_wlast,
    input  wire                     axi3_wvalid,
    output wire                     axi3_wready,
    output wire [5:0]               axi3_bid,
    output wire [1:0]               axi3_bresp,
    output wire                     axi3_bvalid,
    input  wire                     axi3_bready,
    input  wire [5:0]               axi3_arid,
    input  wire [31:0]              axi3_araddr,
    input  wire [7:0]               axi3_arlen,
    input  wire [2:0]               axi3_arsize,
    input  wire [1:0]               axi3_arburst,
    input  wire                     axi3_arlock,
    input  wire [3:0]               axi3_arcache,
    input  wire [2:0]               axi3_arprot,
    input  wire [3:0]               axi3_arqos,
    input  wire                     axi3_arvalid,
    output wire                     axi3_arready,
    output wire [5:0]               axi3_rid,
    output wire [63:0]              axi3_rdata,
    output wire [1:0]               axi3_rresp,
    output wire                     axi3_rlast,
    output wire                     axi3_rvalid,
    input  wire                     axi3_rready,

    // ------------------------------------------------------------------------
    // APB4 register port
    // ------------------------------------------------------------------------
    input  wire                     apb_psel,
    input  wire                     apb_penable,
    input  wire                     apb_pwrite,
    input  wire [11:0]              apb_paddr,
    input  wire [31:0]              apb_pwdata,
    input  wire [3:0]               apb_pstrb,
    input  wire [2:0]               apb_pprot,
    output wire [31:0]              apb_prdata,
    output wire                     apb_pready,
    output wire                     apb_pslverr,

    // ------------------------------------------------------------------------
    // PHY command slot, per channel
    // ------------------------------------------------------------------------
    output wire [NUM_CH-1:0]        phy_cmd_valid,
    output wire [NUM_CH*5-1:0]      phy_cmd_op,
    output wire [NUM_CH*4-1:0]      phy_cmd_bank,
    output wire [NUM_CH*16-1:0]     phy_cmd_row,
    output wire [NUM_CH*6-1:0]      phy_cmd_col,
    output wire [NUM_CH-1:0]        phy_cmd_ap,
    output wire [NUM_CH*8-1:0]      phy_cmd_mra,
    output wire [NUM_CH*8-1:0]      phy_cmd_mrop,

    // ------------------------------------------------------------------------
    // PHY write and read data, per channel
    // ------------------------------------------------------------------------
    output wire [NUM_CH-1:0]        phy_wr_valid,
    output wire [NUM_CH*128-1:0]    phy_wr_data,
    output wire [NUM_CH*16-1:0]     phy_wr_mask,
    input  wire [NUM_CH-1:0]        phy_rd_valid,
    input  wire [NUM_CH*128-1:0]    phy_rd_data,

    // ------------------------------------------------------------------------
    // PHY handshakes, per channel
    // ------------------------------------------------------------------------
    output wire [NUM_CH-1:0]        phy_freq_req,
    output wire [NUM_CH*2-1:0]      phy_freq_fsp,
    input  wire [NUM_CH-1:0]        phy_freq_ack,
    input  wire [NUM_CH-1:0]        phy_upd_req,
    output wire [NUM_CH-1:0]        phy_upd_ack,
    input  wire [NUM_CH-1:0]        phy_train_req,
    output wire [NUM_CH-1:0]        phy_train_start,
    input  wire [NUM_CH-1:0]        phy_train_done,
    output wire [NUM_CH-1:0]        phy_init_req,
    input  wire [NUM_CH-1:0]        phy_init_ack,

    // ------------------------------------------------------------------------
    // Clock manager handshake and interrupt
    // ------------------------------------------------------------------------
    output wire                     clkm_req,
    output wire [1:0]               clkm_fsp,
    input  wire                     clkm_ack,
    output wire                     irq
);

`include "mdc_defs.vh"
`include "mdc_tset.vh"
`include "mdc_regmap.vh"

  // ==========================================================================
  // Configuration and status
  // ==========================================================================
  wire [31:0]               cfg_ctrl;
  wire [31:0]               cfg_amap0;
  wire [31:0]               cfg_amap1;
  wire [31:0]               cfg_amap_xor01;
  wire [31:0]               cfg_amap_xor23;
  wire [31:0]               cfg_txq;
  wire [31:0]               cfg_sched0;
  wire [31:0]               cfg_sched1;
  wire [31:0]               cfg_phy;
  wire [31:0]               cfg_ref0;
  wire [31:0]               cfg_ref1;
  wire [31:0]               cfg_ref_rate;
  wire [31:0]               cfg_pwr0;
  wire [31:0]               cfg_pwr1;
  wire [31:0]               cfg_cal0;
  wire [31:0]               cfg_cal1;
  wire [31:0]               cfg_maint_win;
  wire [127:0]              cfg_qos;
  wire [TSET_W-1:0]         tset_active;
  wire [TSET_W-1:0]         tset_target;
  wire                      tset_swap;
  wire [1:0]                active_fsp;
  wire                      init_done;
  wire                      init_req;
  wire                      switch_req;
  wire [1:0]                switch_target;
  wire [NUM_CH*16-1:0]      seq_mr_entry;
  wire [4:0]                seq_mr_count;
  wire [NUM_CH*2-1:0]       st_pstate;
  wire [NUM_CH-1:0]         st_oos;
  wire [NUM_CH-1:0]         st_train_busy;
  wire [NUM_CH-1:0]         st_ref_unmet;
  wire [NUM_CH-1:0]         st_prog_unmet;
  wire [NUM_CH*3-1:0]       st_temp_code;
  wire [NUM_CH-1:0]         ev_oos;
  wire [NUM_CH-1:0]         ev_temp_high;
  wire [NUM_CH-1:0]         ev_train_done;
  wire [NUM_CH-1:0]         ev_ref_unmet;
  wire [NUM_CH-1:0]         ev_prog_unmet;
  wire [3:0]                port_ev_decerr;
  wire [3:0]                port_ev_slverr;
  wire [NUM_CH-1:0]         fe_chunk_pend [0:3];
  // Only the display port carries urgency, so the other ports' bits go unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0]                fe_rd_unsplit;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NUM_CH-1:0]         hz_chunk_pend;
  reg  [NUM_CH-1:0]         port_chunk_pend;
  reg                       port_disp_rd_pend;
  reg                       urgent_active;
  wire [NUM_CH-1:0]         seq_train_done;

  // ==========================================================================
  // Port-to-channel buses, one vector per port, channel c in slice c
  // ==========================================================================
  wire [NUM_CH-1:0]         fe_rd_valid   [0:3];
  wire [NUM_CH-1:0]         fe_rd_ready   [0:3];
  wire [NUM_CH*7-1:0]       fe_rd_bslot   [0:3];
  wire [NUM_CH*4-1:0]       fe_rd_bank    [0:3];
  wire [NUM_CH*16-1:0]      fe_rd_row     [0:3];
  wire [NUM_CH*6-1:0]       fe_rd_col     [0:3];
  wire [NUM_CH-1:0]         fe_wr_valid   [0:3];
  wire [NUM_CH-1:0]         fe_wr_ready   [0:3];
  wire [NUM_CH*7-1:0]       fe_wr_bslot   [0:3];
  wire [NUM_CH*4-1:0]       fe_wr_bank    [0:3];
  wire [NUM_CH*16-1:0]      fe_wr_row     [0:3];
  wire [NUM_CH*6-1:0]       fe_wr_col     [0:3];
  wire [NUM_CH-1:0]         fe_wr_masked  [0:3];
  wire [NUM_CH-1:0]         port_wb_valid [0:3];
  wire [NUM_CH*256-1:0]     port_wb_data  [0:3];
  wire [NUM_CH*32-1:0]      port_wb_strb  [0:3];
  wire [NUM_CH-1:0]         port_rb_valid [0:3];

  // Channel side
  wire [NUM_CH-1:0]         ins_valid;
  wire [NUM_CH-1:0]         ins_write;
  wire [NUM_CH*2-1:0]       ins_port;
  wire [NUM_CH*7-1:0]       ins_bslot;
  wire [NUM_CH*4-1:0]       ins_bank;
  wire [NUM_CH*16-1:0]      ins_row;
  wire [NUM_CH*6-1:0]       ins_col;
  wire [NUM_CH-1:0]         ins_masked;
  wire [NUM_CH-1:0]         txq_acc_rd;
  wire [NUM_CH-1:0]         txq_acc_urg;
  wire [NUM_CH-1:0]         txq_acc_wr;
  wire [NUM_CH-1:0]         wb_rd_valid;
  wire [NUM_CH*2-1:0]       wb_rd_port;
  wire [NUM_CH*7-1:0]       wb_rd_bslot;
  reg  [NUM_CH*256-1:0]     wb_rd_data;
  reg  [NUM_CH*32-1:0]      wb_rd_strb;
  wire [NUM_CH-1:0]         rb_wr_valid;
  wire [NUM_CH*2-1:0]       rb_wr_port;
  wire [NUM_CH*7-1:0]       rb_wr_bslot;
  wire [NUM_CH*256-1:0]     rb_wr_data;
  wire [NUM_CH-1:0]         rb_wr_err;
  wire [NUM_CH-1:0]         chan_idle;
  wire [NUM_CH-1:0]         chan_tm_idle;
  wire [NUM_CH-1:0]         chan_slot_valid;
  wire [NUM_CH-1:0]         chan_slot_maint;
  wire [NUM_CH*2-1:0]       chan_slot_mreq;

  // Sequencer
  wire                      seq_ready;
  wire                      seq_busy;
  wire                      seq_swap;
  wire [1:0]                seq_swap_fsp;
  wire                      seq_init_done;
  wire                      seq_switch_done;
  wire [NUM_CH*4-1:0]       seq_mr_idx;
  wire [NUM_CH-1:0]         seq_hold;
  wire [NUM_CH-1:0]         seq_mreq_valid;
  wire [NUM_CH*5-1:0]       seq_mreq_op;
  wire [NUM_CH*4-1:0]       seq_mreq_bank;
  wire [NUM_CH*8-1:0]       seq_mreq_mra;
  wire [NUM_CH*8-1:0]       seq_mreq_mrop;
  wire [NUM_CH-1:0]         seq_mreq_force;
  wire [NUM_CH*16-1:0]      seq_mreq_banks;
  wire [NUM_CH-1:0]         seq_ref_prep;
  wire [NUM_CH-1:0]         ref_prep_done;
  wire [NUM_CH-1:0]         seq_train_req;

  // ==========================================================================
  // Handshake inputs
  // ==========================================================================
  // Every handshake input from the PHYs and the clock manager is registered
  // once at the pins. They all move by the same cycle, so their order is kept.
  reg  [NUM_CH-1:0]         phy_init_ack_q;
  reg  [NUM_CH-1:0]         phy_freq_ack_q;
  reg  [NUM_CH-1:0]         phy_upd_req_q;
  reg  [NUM_CH-1:0]         phy_train_req_q;
  reg  [NUM_CH-1:0]         phy_train_done_q;
  reg                       clkm_ack_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_init_ack_q   <= {NUM_CH{1'b0}};
      phy_freq_ack_q   <= {NUM_CH{1'b0}};
      phy_upd_req_q    <= {NUM_CH{1'b0}};
      phy_train_req_q  <= {NUM_CH{1'b0}};
      phy_train_done_q <= {NUM_CH{1'b0}};
      clkm_ack_q       <= 1'b0;
    end else begin
      phy_init_ack_q   <= phy_init_ack;
      phy_freq_ack_q   <= phy_freq_ack;
      phy_upd_req_q    <= phy_upd_req;
      phy_train_req_q  <= phy_train_req;
      phy_train_done_q <= phy_train_done;
      clkm_ack_q       <= clkm_ack;
    end
  end

  // ==========================================================================
  // Display urgency
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      urgent_active <= 1'b0;
    end else begin
      urgent_active <= (axi2_urgency != 2'd0) &&
          (axi2_urgency >= cfg_sched1[SCHED_URG_LEVEL_LSB+:2]);
    end
  end

  // Unsplit display read, two cycles late like the chunk terms
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) port_disp_rd_pend <= 1'b0;
    else port_disp_rd_pend <= fe_rd_unsplit[2];
  end

  // ==========================================================================
  // Register block
  // ==========================================================================
  mdc_regs #(
      .NUM_CH(NUM_CH)
  ) u_regs (
      .clk               (clk),
      .rst_n             (rst_n),
      .apb_psel          (apb_psel),
      .apb_penable       (apb_penable),
      .apb_pwrite        (apb_pwrite),
      .apb_paddr         (apb_paddr),
      .apb_pwdata        (apb_pwdata),
      .apb_pstrb         (apb_pstrb),
      .apb_pprot         (apb_pprot),
      .apb_prdata        (apb_prdata),
      .apb_pready        (apb_pready),
      .apb_pslverr       (apb_pslverr),
      .cfg_ctrl          (cfg_ctrl),
      .cfg_amap0         (cfg_amap0),
      .cfg_amap1         (cfg_amap1),
      .cfg_amap_xor01    (cfg_amap_xor01),
      .cfg_amap_xor23    (cfg_amap_xor23),
      .cfg_txq           (cfg_txq),
      .cfg_sched0        (cfg_sched0),
      .cfg_sched1        (cfg_sched1),
      .cfg_phy           (cfg_phy),
      .cfg_ref0          (cfg_ref0),
      .cfg_ref1          (cfg_ref1),
      .cfg_ref_rate      (cfg_ref_rate),
      .cfg_pwr0          (cfg_pwr0),
      .cfg_pwr1          (cfg_pwr1),
      .cfg_cal0          (cfg_cal0),
      .cfg_cal1          (cfg_cal1),
      .cfg_maint_win     (cfg_maint_win),
      .cfg_qos           (cfg_qos),
      .tset_active       (tset_active),
      .tset_swap         (tset_swap),
      .active_fsp        (active_fsp),
      .init_done         (init_done),
      .init_req          (init_req),
      .switch_req        (switch_req),
      .switch_target     (switch_target),
      .seq_ready         (seq_ready),
      .seq_busy          (seq_busy),
      .seq_swap          (seq_swap),
      .seq_swap_fsp      (seq_swap_fsp),
      .seq_init_done     (seq_init_done),
      .seq_switch_done   (seq_switch_done),
      .tset_target       (tset_target),
      .seq_mr_idx        (seq_mr_idx),
      .seq_mr_entry      (seq_mr_entry),
      .seq_mr_count      (seq_mr_count),
      .st_pstate         (st_pstate),
      .st_oos            (st_oos),
      .st_train_busy     (st_train_busy),
      .st_ref_unmet      (st_ref_unmet),
      .st_prog_unmet     (st_prog_unmet),
      .st_temp_code      (st_temp_code),
      .ev_oos            (ev_oos),
      .ev_temp_high      (ev_temp_high),
      .ev_train_done     (ev_train_done),
      .ev_ref_unmet      (ev_ref_unmet),
      .ev_prog_unmet     (ev_prog_unmet),
      .ev_decerr         (|port_ev_decerr),
      .ev_slverr         (|port_ev_slverr),
      .phy_cmd_valid     (phy_cmd_valid),
      .phy_cmd_op        (phy_cmd_op),
      .irq               (irq)
  );

  // ==========================================================================
  // Frequency-change sequencer
  // ==========================================================================
  mdc_fsp_seq #(
      .NUM_CH(NUM_CH)
  ) u_seq (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_ctrl          (cfg_ctrl),
      .tset_active       (tset_active),
      .tset_target       (tset_target),
      .init_req          (init_req),
      .switch_req        (switch_req),
      .switch_target     (switch_target),
      .seq_ready         (seq_ready),
      .seq_busy          (seq_busy),
      .seq_swap          (seq_swap),
      .seq_swap_fsp      (seq_swap_fsp),
      .seq_init_done     (seq_init_done),
      .seq_switch_done   (seq_switch_done),
      .seq_mr_idx        (seq_mr_idx),
      .seq_mr_entry      (seq_mr_entry),
      .seq_mr_count      (seq_mr_count),
      .seq_hold          (seq_hold),
      .seq_mreq_valid    (seq_mreq_valid),
      .seq_mreq_op       (seq_mreq_op),
      .seq_mreq_bank     (seq_mreq_bank),
      .seq_mreq_mra      (seq_mreq_mra),
      .seq_mreq_mrop     (seq_mreq_mrop),
      .seq_mreq_force    (seq_mreq_force),
      .seq_mreq_banks    (seq_mreq_banks),
      .chan_slot_valid   (chan_slot_valid),
      .chan_slot_maint   (chan_slot_maint),
      .chan_slot_mreq    (chan_slot_mreq),
      .chan_idle         (chan_idle),
      .chan_tm_idle      (chan_tm_idle),
      .seq_ref_prep      (seq_ref_prep),
      .ref_prep_done     (ref_prep_done),
      .seq_train_req     (seq_train_req),
      .seq_train_done    (seq_train_done),
      .phy_init_req      (phy_init_req),
      .phy_init_ack      (phy_init_ack_q),
      .phy_freq_req      (phy_freq_req),
      .phy_freq_fsp      (phy_freq_fsp),
      .phy_freq_ack      (phy_freq_ack_q),
      .clkm_req          (clkm_req),
      .clkm_fsp          (clkm_fsp),
      .clkm_ack          (clkm_ack_q)
  );

  // ==========================================================================
  // Port front ends
  // ==========================================================================
  // Port 0, CPU cluster
  mdc_port_fe #(
      .PORT  (0),
      .NUM_CH(NUM_CH),
      .DATA_W(128)
  ) u_port0 (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_awid         (axi0_awid),
      .s_awaddr       (axi0_awaddr),
      .s_awlen        (axi0_awlen),
      .s_awsize       (axi0_awsize),
      .s_awburst      (axi0_awburst),
      .s_awvalid      (axi0_awvalid),
      .s_awready      (axi0_awready),
      .s_wdata        (axi0_wdata),
      .s_wstrb        (axi0_wstrb),
      .s_wlast        (axi0_wlast),
      .s_wvalid       (axi0_wvalid),
      .s_wready       (axi0_wready),
      .s_bid          (axi0_bid),
      .s_bresp        (axi0_bresp),
      .s_bvalid       (axi0_bvalid),
      .s_bready       (axi0_bready),
      .s_arid         (axi0_arid),
      .s_araddr       (axi0_araddr),
      .s_arlen        (axi0_arlen),
      .s_arsize       (axi0_arsize),
      .s_arburst      (axi0_arburst),
      .s_arvalid      (axi0_arvalid),
      .s_arready      (axi0_arready),
      .s_rid          (axi0_rid),
      .s_rdata        (axi0_rdata),
      .s_rresp        (axi0_rresp),
      .s_rlast        (axi0_rlast),
      .s_rvalid       (axi0_rvalid),
      .s_rready       (axi0_rready),
      .cfg_amap0      (cfg_amap0),
      .cfg_amap1      (cfg_amap1),
      .cfg_amap_xor01 (cfg_amap_xor01),
      .cfg_amap_xor23 (cfg_amap_xor23),
      .fe_rd_valid    (fe_rd_valid[0]),
      .fe_rd_ready    (fe_rd_ready[0]),
      .fe_rd_bslot    (fe_rd_bslot[0]),
      .fe_rd_bank     (fe_rd_bank[0]),
      .fe_rd_row      (fe_rd_row[0]),
      .fe_rd_col      (fe_rd_col[0]),
      .fe_wr_valid    (fe_wr_valid[0]),
      .fe_wr_ready    (fe_wr_ready[0]),
      .fe_wr_bslot    (fe_wr_bslot[0]),
      .fe_wr_bank     (fe_wr_bank[0]),
      .fe_wr_row      (fe_wr_row[0]),
      .fe_wr_col      (fe_wr_col[0]),
      .fe_wr_masked   (fe_wr_masked[0]),
      .wb_rd_valid    (port_wb_valid[0]),
      .wb_rd_bslot    (wb_rd_bslot),
      .wb_rd_data     (port_wb_data[0]),
      .wb_rd_strb     (port_wb_strb[0]),
      .rb_wr_valid    (port_rb_valid[0]),
      .rb_wr_bslot    (rb_wr_bslot),
      .rb_wr_data     (rb_wr_data),
      .rb_wr_err      (rb_wr_err),
      .ev_decerr      (port_ev_decerr[0]),
      .ev_slverr      (port_ev_slverr[0]),
      .fe_chunk_pend  (fe_chunk_pend[0]),
      .fe_rd_unsplit  (fe_rd_unsplit[0])
  );

  // Port 1, NPU
  mdc_port_fe #(
      .PORT  (1),
      .NUM_CH(NUM_CH),
      .DATA_W(256)
  ) u_port1 (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_awid         (axi1_awid),
      .s_awaddr       (axi1_awaddr),
      .s_awlen        (axi1_awlen),
      .s_awsize       (axi1_awsize),
      .s_awburst      (axi1_awburst),
      .s_awvalid      (axi1_awvalid),
      .s_awready      (axi1_awready),
      .s_wdata        (axi1_wdata),
      .s_wstrb        (axi1_wstrb),
      .s_wlast        (axi1_wlast),
      .s_wvalid       (axi1_wvalid),
      .s_wready       (axi1_wready),
      .s_bid          (axi1_bid),
      .s_bresp        (axi1_bresp),
      .s_bvalid       (axi1_bvalid),
      .s_bready       (axi1_bready),
      .s_arid         (axi1_arid),
      .s_araddr       (axi1_araddr),
      .s_arlen        (axi1_arlen),
      .s_arsize       (axi1_arsize),
      .s_arburst      (axi1_arburst),
      .s_arvalid      (axi1_arvalid),
      .s_arready      (axi1_arready),
      .s_rid          (axi1_rid),
      .s_rdata        (axi1_rdata),
      .s_rresp        (axi1_rresp),
      .s_rlast        (axi1_rlast),
      .s_rvalid       (axi1_rvalid),
      .s_rready       (axi1_rready),
      .cfg_amap0      (cfg_amap0),
      .cfg_amap1      (cfg_amap1),
      .cfg_amap_xor01 (cfg_amap_xor01),
      .cfg_amap_xor23 (cfg_amap_xor23),
      .fe_rd_valid    (fe_rd_valid[1]),
      .fe_rd_ready    (fe_rd_ready[1]),
      .fe_rd_bslot    (fe_rd_bslot[1]),
      .fe_rd_bank     (fe_rd_bank[1]),
      .fe_rd_row      (fe_rd_row[1]),
      .fe_rd_col      (fe_rd_col[1]),
      .fe_wr_valid    (fe_wr_valid[1]),
      .fe_wr_ready    (fe_wr_ready[1]),
      .fe_wr_bslot    (fe_wr_bslot[1]),
      .fe_wr_bank     (fe_wr_bank[1]),
      .fe_wr_row      (fe_wr_row[1]),
      .fe_wr_col      (fe_wr_col[1]),
      .fe_wr_masked   (fe_wr_masked[1]),
      .wb_rd_valid    (port_wb_valid[1]),
      .wb_rd_bslot    (wb_rd_bslot),
      .wb_rd_data     (port_wb_data[1]),
      .wb_rd_strb     (port_wb_strb[1]),
      .rb_wr_valid    (port_rb_valid[1]),
      .rb_wr_bslot    (rb_wr_bslot),
      .rb_wr_data     (rb_wr_data),
      .rb_wr_err      (rb_wr_err),
      .ev_decerr      (port_ev_decerr[1]),
      .ev_slverr      (port_ev_slverr[1]),
      .fe_chunk_pend  (fe_chunk_pend[1]),
      .fe_rd_unsplit  (fe_rd_unsplit[1])
  );

  // Port 2, camera and display
  mdc_port_fe #(
      .PORT  (2),
      .NUM_CH(NUM_CH),
      .DATA_W(128)
  ) u_port2 (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_awid         (axi2_awid),
      .s_awaddr       (axi2_awaddr),
      .s_awlen        (axi2_awlen),
      .s_awsize       (axi2_awsize),
      .s_awburst      (axi2_awburst),
      .s_awvalid      (axi2_awvalid),
      .s_awready      (axi2_awready),
      .s_wdata        (axi2_wdata),
      .s_wstrb        (axi2_wstrb),
      .s_wlast        (axi2_wlast),
      .s_wvalid       (axi2_wvalid),
      .s_wready       (axi2_wready),
      .s_bid          (axi2_bid),
      .s_bresp        (axi2_bresp),
      .s_bvalid       (axi2_bvalid),
      .s_bready       (axi2_bready),
      .s_arid         (axi2_arid),
      .s_araddr       (axi2_araddr),
      .s_arlen        (axi2_arlen),
      .s_arsize       (axi2_arsize),
      .s_arburst      (axi2_arburst),
      .s_arvalid      (axi2_arvalid),
      .s_arready      (axi2_arready),
      .s_rid          (axi2_rid),
      .s_rdata        (axi2_rdata),
      .s_rresp        (axi2_rresp),
      .s_rlast        (axi2_rlast),
      .s_rvalid       (axi2_rvalid),
      .s_rready       (axi2_rready),
      .cfg_amap0      (cfg_amap0),
      .cfg_amap1      (cfg_amap1),
      .cfg_amap_xor01 (cfg_amap_xor01),
      .cfg_amap_xor23 (cfg_amap_xor23),
      .fe_rd_valid    (fe_rd_valid[2]),
      .fe_rd_ready    (fe_rd_ready[2]),
      .fe_rd_bslot    (fe_rd_bslot[2]),
      .fe_rd_bank     (fe_rd_bank[2]),
      .fe_rd_row      (fe_rd_row[2]),
      .fe_rd_col      (fe_rd_col[2]),
      .fe_wr_valid    (fe_wr_valid[2]),
      .fe_wr_ready    (fe_wr_ready[2]),
      .fe_wr_bslot    (fe_wr_bslot[2]),
      .fe_wr_bank     (fe_wr_bank[2]),
      .fe_wr_row      (fe_wr_row[2]),
      .fe_wr_col      (fe_wr_col[2]),
      .fe_wr_masked   (fe_wr_masked[2]),
      .wb_rd_valid    (port_wb_valid[2]),
      .wb_rd_bslot    (wb_rd_bslot),
      .wb_rd_data     (port_wb_data[2]),
      .wb_rd_strb     (port_wb_strb[2]),
      .rb_wr_valid    (port_rb_valid[2]),
      .rb_wr_bslot    (rb_wr_bslot),
      .rb_wr_data     (rb_wr_data),
      .rb_wr_err      (rb_wr_err),
      .ev_decerr      (port_ev_decerr[2]),
      .ev_slverr      (port_ev_slverr[2]),
      .fe_chunk_pend  (fe_chunk_pend[2]),
      .fe_rd_unsplit  (fe_rd_unsplit[2])
  );

  // Port 3, audio island
  mdc_port_fe #(
      .PORT  (3),
      .NUM_CH(NUM_CH),
      .DATA_W(64)
  ) u_port3 (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_awid         (axi3_awid),
      .s_awaddr       (axi3_awaddr),
      .s_awlen        (axi3_awlen),
      .s_awsize       (axi3_awsize),
      .s_awburst      (axi3_awburst),
      .s_awvalid      (axi3_awvalid),
      .s_awready      (axi3_awready),
      .s_wdata        (axi3_wdata),
      .s_wstrb        (axi3_wstrb),
      .s_wlast        (axi3_wlast),
      .s_wvalid       (axi3_wvalid),
      .s_wready       (axi3_wready),
      .s_bid          (axi3_bid),
      .s_bresp        (axi3_bresp),
      .s_bvalid       (axi3_bvalid),
      .s_bready       (axi3_bready),
      .s_arid         (axi3_arid),
      .s_araddr       (axi3_araddr),
      .s_arlen        (axi3_arlen),
      .s_arsize       (axi3_arsize),
      .s_arburst      (axi3_arburst),
      .s_arvalid      (axi3_arvalid),
      .s_arready      (axi3_arready),
      .s_rid          (axi3_rid),
      .s_rdata        (axi3_rdata),
      .s_rresp        (axi3_rresp),
      .s_rlast        (axi3_rlast),
      .s_rvalid       (axi3_rvalid),
      .s_rready       (axi3_rready),
      .cfg_amap0      (cfg_amap0),
      .cfg_amap1      (cfg_amap1),
      .cfg_amap_xor01 (cfg_amap_xor01),
      .cfg_amap_xor23 (cfg_amap_xor23),
      .fe_rd_valid    (fe_rd_valid[3]),
      .fe_rd_ready    (fe_rd_ready[3]),
      .fe_rd_bslot    (fe_rd_bslot[3]),
      .fe_rd_bank     (fe_rd_bank[3]),
      .fe_rd_row      (fe_rd_row[3]),
      .fe_rd_col      (fe_rd_col[3]),
      .fe_wr_valid    (fe_wr_valid[3]),
      .fe_wr_ready    (fe_wr_ready[3]),
      .fe_wr_bslot    (fe_wr_bslot[3]),
      .fe_wr_bank     (fe_wr_bank[3]),
      .fe_wr_row      (fe_wr_row[3]),
      .fe_wr_col      (fe_wr_col[3]),
      .fe_wr_masked   (fe_wr_masked[3]),
      .wb_rd_valid    (port_wb_valid[3]),
      .wb_rd_bslot    (wb_rd_bslot),
      .wb_rd_data     (port_wb_data[3]),
      .wb_rd_strb     (port_wb_strb[3]),
      .rb_wr_valid    (port_rb_valid[3]),
      .rb_wr_bslot    (rb_wr_bslot),
      .rb_wr_data     (rb_wr_data),
      .rb_wr_err      (rb_wr_err),
      .ev_decerr      (port_ev_decerr[3]),
      .ev_slverr      (port_ev_slverr[3]),
      .fe_chunk_pend  (fe_chunk_pend[3]),
      .fe_rd_unsplit  (fe_rd_unsplit[3])
  );

  // ==========================================================================
  // Channel start
  // ==========================================================================
  // A skip-init load swaps the active set and sets init_done in one cycle.
  // The timing engine needs four command-free cycles after a swap, so the
  // channels see init_done four cycles late.
  reg  [3:0]                init_done_pipe;
  wire                      chan_init_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_pipe <= 4'd0;
    end else begin
      init_done_pipe <= {init_done_pipe[2:0], init_done};
    end
  end

  assign chan_init_done = init_done & init_done_pipe[3];

  // ==========================================================================
  // Refresh tick, shared by every channel
  // ==========================================================================
  wire                      ref_tick_q;

  // An acknowledge left high by a handshake that a reset cut short belongs
  // to no switch, so the tick takes the new period only while it is asked.
  wire                      tick_clkm_ack = clkm_ack_q && clkm_req;

  mdc_tick #(
      .TICK_W(TS_TICK_W)
  ) u_tick (
      .clk        (clk),
      .rst_n      (rst_n),
      .active_tick(tset_active[TS_TICK_LSB+:TS_TICK_W]),
      .target_tick(tset_target[TS_TICK_LSB+:TS_TICK_W]),
      .active_swap(tset_swap),
      .clkm_ack_q (tick_clkm_ack),
      .tick       (ref_tick_q)
  );

  // ==========================================================================
  // All-bank refresh across the channels
  // ==========================================================================
  // Each channel sees the wants of the others, and whether every other
  // channel that can join is ready for its REFAB. A want is passed on only
  // once it is forced or ready, so that a refresh that another channel
  // postpones under traffic does not keep this channel awake. The terms of
  // the other channels are registered here, so no path runs from one channel
  // into the pick of another, and each channel registers its own ready term
  // to match.
  wire [NUM_CH-1:0]         ref_ab_want;
  wire [NUM_CH-1:0]         ref_ab_force;
  wire [NUM_CH-1:0]         ref_ab_ready;
  wire [NUM_CH-1:0]         ref_join_ok;
  reg  [NUM_CH-1:0]         ref_pair_on_d;
  reg  [NUM_CH-1:0]         ref_pair_want_d;
  reg  [NUM_CH-1:0]         ref_pair_force_d;
  reg  [NUM_CH-1:0]         ref_pair_ready_d;
  reg  [NUM_CH-1:0]         ref_pair_on_q;
  reg  [NUM_CH-1:0]         ref_pair_want_q;
  reg  [NUM_CH-1:0]         ref_pair_force_q;
  reg  [NUM_CH-1:0]         ref_pair_ready_q;
  integer                   rc;
  integer                   ro;

  always @(*) begin
    for (rc = 0; rc < NUM_CH; rc = rc + 1) begin
      ref_pair_on_d[rc]    = 1'b0;
      ref_pair_want_d[rc]  = 1'b0;
      ref_pair_force_d[rc] = 1'b0;
      ref_pair_ready_d[rc] = 1'b1;
      for (ro = 0; ro < NUM_CH; ro = ro + 1) begin
        if (ro != rc) begin
          ref_pair_on_d[rc]    = ref_pair_on_d[rc] | ref_join_ok[ro];
          ref_pair_want_d[rc]  = ref_pair_want_d[rc] |
              (ref_ab_want[ro] & (ref_ab_force[ro] | ref_ab_ready[ro]));
          ref_pair_force_d[rc] = ref_pair_force_d[rc] | ref_ab_force[ro];
          ref_pair_ready_d[rc] = ref_pair_ready_d[rc] & (~ref_join_ok[ro] | ref_ab_ready[ro]);
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_pair_on_q    <= {NUM_CH{1'b0}};
      ref_pair_want_q  <= {NUM_CH{1'b0}};
      ref_pair_force_q <= {NUM_CH{1'b0}};
      ref_pair_ready_q <= {NUM_CH{1'b0}};
    end else begin
      ref_pair_on_q    <= ref_pair_on_d;
      ref_pair_want_q  <= ref_pair_want_d;
      ref_pair_force_q <= ref_pair_force_d;
      ref_pair_ready_q <= ref_pair_ready_d;
    end
  end

  // ==========================================================================
  // Channels
  // ==========================================================================
  genvar ch;
  genvar pt;
  generate
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin : g_ch
      reg  [1:0]  wb_port_d1;
      reg  [1:0]  wb_port_d2;

      // Buffer access steering by port
      for (pt = 0; pt < 4; pt = pt + 1) begin : g_port_sel
        assign port_wb_valid[pt][ch] = wb_rd_valid[ch] & (wb_rd_port[ch*2+:2] == pt);
        assign port_rb_valid[pt][ch] = rb_wr_valid[ch] & (rb_wr_port[ch*2+:2] == pt);
      end

      // Write-buffer data returns two cycles after the request
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wb_port_d1 <= 2'd0;
          wb_port_d2 <= 2'd0;
        end else begin
          wb_port_d1 <= wb_rd_port[ch*2+:2];
          wb_port_d2 <= wb_port_d1;
        end
      end

      always @(*) begin
        case (wb_port_d2)
          2'd0:    wb_rd_data[ch*256+:256] = port_wb_data[0][ch*256+:256];
          2'd1:    wb_rd_data[ch*256+:256] = port_wb_data[1][ch*256+:256];
          2'd2:    wb_rd_data[ch*256+:256] = port_wb_data[2][ch*256+:256];
          default: wb_rd_data[ch*256+:256] = port_wb_data[3][ch*256+:256];
        endcase
        case (wb_port_d2)
          2'd0:    wb_rd_strb[ch*32+:32] = port_wb_strb[0][ch*32+:32];
          2'd1:    wb_rd_strb[ch*32+:32] = port_wb_strb[1][ch*32+:32];
          2'd2:    wb_rd_strb[ch*32+:32] = port_wb_strb[2][ch*32+:32];
          default: wb_rd_strb[ch*32+:32] = port_wb_strb[3][ch*32+:32];
        endcase
      end

      // Hazard tracker and QoS arbiter
      wire [3:0]   hz_rd_valid;
      wire [27:0]  hz_rd_bslot;
      wire [103:0] hz_rd_caddr;
      wire [3:0]   hz_wr_valid;
      wire [27:0]  hz_wr_bslot;
      wire [103:0] hz_wr_caddr;
      wire [3:0]   hz_wr_masked;
      wire [3:0]   arb_rd_take;
      wire [3:0]   arb_wr_take;
      wire [3:0]   ch_rd_ready;
      wire [3:0]   ch_wr_ready;

      for (pt = 0; pt < 4; pt = pt + 1) begin : g_port_ready
        assign fe_rd_ready[pt][ch] = ch_rd_ready[pt];
        assign fe_wr_ready[pt][ch] = ch_wr_ready[pt];
      end

      // Port-side work of the channel, two cycles late. The first flop sits
      // in each front end and in the hazard tracker, this one next to them.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) port_chunk_pend[ch] <= 1'b0;
        else port_chunk_pend[ch] <= fe_chunk_pend[0][ch] | fe_chunk_pend[1][ch] |
            fe_chunk_pend[2][ch] | fe_chunk_pend[3][ch] | hz_chunk_pend[ch];
      end

      mdc_hazard u_hazard (
          .clk          (clk),
          .rst_n        (rst_n),
          .fe_rd_valid  ({fe_rd_valid[3][ch], fe_rd_valid[2][ch], fe_rd_valid[1][ch], fe_rd_valid[0][ch]}),
          .fe_rd_ready  (ch_rd_ready),
          .fe_rd_bslot  ({fe_rd_bslot[3][ch*7+:7], fe_rd_bslot[2][ch*7+:7], fe_rd_bslot[1][ch*7+:7], fe_rd_bslot[0][ch*7+:7]}),
          .fe_rd_bank   ({fe_rd_bank[3][ch*4+:4], fe_rd_bank[2][ch*4+:4], fe_rd_bank[1][ch*4+:4], fe_rd_bank[0][ch*4+:4]}),
          .fe_rd_row    ({fe_rd_row[3][ch*16+:16], fe_rd_row[2][ch*16+:16], fe_rd_row[1][ch*16+:16], fe_rd_row[0][ch*16+:16]}),
          .fe_rd_col    ({fe_rd_col[3][ch*6+:6], fe_rd_col[2][ch*6+:6], fe_rd_col[1][ch*6+:6], fe_rd_col[0][ch*6+:6]}),
          .fe_wr_valid  ({fe_wr_valid[3][ch], fe_wr_valid[2][ch], fe_wr_valid[1][ch], fe_wr_valid[0][ch]}),
          .fe_wr_ready  (ch_wr_ready),
          .fe_wr_bslot  ({fe_wr_bslot[3][ch*7+:7], fe_wr_bslot[2][ch*7+:7], fe_wr_bslot[1][ch*7+:7], fe_wr_bslot[0][ch*7+:7]}),
          .fe_wr_bank   ({fe_wr_bank[3][ch*4+:4], fe_wr_bank[2][ch*4+:4], fe_wr_bank[1][ch*4+:4], fe_wr_bank[0][ch*4+:4]}),
          .fe_wr_row    ({fe_wr_row[3][ch*16+:16], fe_wr_row[2][ch*16+:16], fe_wr_row[1][ch*16+:16], fe_wr_row[0][ch*16+:16]}),
          .fe_wr_col    ({fe_wr_col[3][ch*6+:6], fe_wr_col[2][ch*6+:6], fe_wr_col[1][ch*6+:6], fe_wr_col[0][ch*6+:6]}),
          .fe_wr_masked ({fe_wr_masked[3][ch], fe_wr_masked[2][ch], fe_wr_masked[1][ch], fe_wr_masked[0][ch]}),
          .hz_rd_valid  (hz_rd_valid),
          .hz_rd_bslot  (hz_rd_bslot),
          .hz_rd_caddr  (hz_rd_caddr),
          .hz_wr_valid  (hz_wr_valid),
          .hz_wr_bslot  (hz_wr_bslot),
          .hz_wr_caddr  (hz_wr_caddr),
          .hz_wr_masked (hz_wr_masked),
          .arb_rd_take  (arb_rd_take),
          .arb_wr_take  (arb_wr_take),
          .hz_chunk_pend(hz_chunk_pend[ch])
      );

      mdc_qos_arb u_qos_arb (
          .clk           (clk),
          .rst_n         (rst_n),
          .cfg_qos       (cfg_qos),
          .urgent_active (urgent_active),
          .hz_rd_valid   (hz_rd_valid),
          .hz_rd_bslot   (hz_rd_bslot),
          .hz_rd_caddr   (hz_rd_caddr),
          .hz_wr_valid   (hz_wr_valid),
          .hz_wr_bslot   (hz_wr_bslot),
          .hz_wr_caddr   (hz_wr_caddr),
          .hz_wr_masked  (hz_wr_masked),
          .arb_rd_take   (arb_rd_take),
          .arb_wr_take   (arb_wr_take),
          .ins_valid     (ins_valid[ch]),
          .ins_write     (ins_write[ch]),
          .ins_port      (ins_port[ch*2+:2]),
          .ins_bslot     (ins_bslot[ch*7+:7]),
          .ins_bank      (ins_bank[ch*4+:4]),
          .ins_row       (ins_row[ch*16+:16]),
          .ins_col       (ins_col[ch*6+:6]),
          .ins_masked    (ins_masked[ch]),
          .txq_acc_rd    (txq_acc_rd[ch]),
          .txq_acc_urg   (txq_acc_urg[ch]),
          .txq_acc_wr    (txq_acc_wr[ch])
      );

      mdc_chan u_chan (
          .clk             (clk),
          .rst_n           (rst_n),
          .cfg_ctrl        (cfg_ctrl),
          .cfg_txq         (cfg_txq),
          .cfg_sched0      (cfg_sched0),
          .cfg_sched1      (cfg_sched1),
          .cfg_phy         (cfg_phy),
          .cfg_ref0        (cfg_ref0),
          .cfg_ref1        (cfg_ref1),
          .cfg_ref_rate    (cfg_ref_rate),
          .cfg_pwr0        (cfg_pwr0),
          .cfg_pwr1        (cfg_pwr1),
          .cfg_cal0        (cfg_cal0),
          .cfg_cal1        (cfg_cal1),
          .cfg_maint_win   (cfg_maint_win),
          .tset_active     (tset_active),
          .tset_swap       (tset_swap),
          .init_done       (chan_init_done),
          .urgent_active   (urgent_active),
          .urgency_level   (axi2_urgency),
          .disp_rd_pend    (port_disp_rd_pend),
          .port_chunk_pend (port_chunk_pend[ch]),
          .ref_tick        (ref_tick_q),
          .ref_ab_want     (ref_ab_want[ch]),
          .ref_ab_force    (ref_ab_force[ch]),
          .ref_ab_ready    (ref_ab_ready[ch]),
          .ref_ab_join_ok  (ref_join_ok[ch]),
          .ref_pair_on     (ref_pair_on_q[ch]),
          .ref_pair_want   (ref_pair_want_q[ch]),
          .ref_pair_force  (ref_pair_force_q[ch]),
          .ref_pair_ready  (ref_pair_ready_q[ch]),
          .ins_valid       (ins_valid[ch]),
          .ins_write       (ins_write[ch]),
          .ins_port        (ins_port[ch*2+:2]),
          .ins_bslot       (ins_bslot[ch*7+:7]),
          .ins_bank        (ins_bank[ch*4+:4]),
          .ins_row         (ins_row[ch*16+:16]),
          .ins_col         (ins_col[ch*6+:6]),
          .ins_masked      (ins_masked[ch]),
          .txq_acc_rd      (txq_acc_rd[ch]),
          .txq_acc_urg     (txq_acc_urg[ch]),
          .txq_acc_wr      (txq_acc_wr[ch]),
          .wb_rd_valid     (wb_rd_valid[ch]),
          .wb_rd_port      (wb_rd_port[ch*2+:2]),
          .wb_rd_bslot     (wb_rd_bslot[ch*7+:7]),
          .wb_rd_data      (wb_rd_data[ch*256+:256]),
          .wb_rd_strb      (wb_rd_strb[ch*32+:32]),
          .rb_wr_valid     (rb_wr_valid[ch]),
          .rb_wr_port      (rb_wr_port[ch*2+:2]),
          .rb_wr_bslot     (rb_wr_bslot[ch*7+:7]),
          .rb_wr_data      (rb_wr_data[ch*256+:256]),
          .rb_wr_err       (rb_wr_err[ch]),
          .phy_cmd_valid   (phy_cmd_valid[ch]),
          .phy_cmd_op      (phy_cmd_op[ch*5+:5]),
          .phy_cmd_bank    (phy_cmd_bank[ch*4+:4]),
          .phy_cmd_row     (phy_cmd_row[ch*16+:16]),
          .phy_cmd_col     (phy_cmd_col[ch*6+:6]),
          .phy_cmd_ap      (phy_cmd_ap[ch]),
          .phy_cmd_mra     (phy_cmd_mra[ch*8+:8]),
          .phy_cmd_mrop    (phy_cmd_mrop[ch*8+:8]),
          .phy_wr_valid    (phy_wr_valid[ch]),
          .phy_wr_data     (phy_wr_data[ch*128+:128]),
          .phy_wr_mask     (phy_wr_mask[ch*16+:16]),
          .phy_rd_valid    (phy_rd_valid[ch]),
          .phy_rd_data     (phy_rd_data[ch*128+:128]),
          .phy_upd_req     (phy_upd_req_q[ch]),
          .phy_upd_ack     (phy_upd_ack[ch]),
          .phy_train_req   (phy_train_req_q[ch]),
          .phy_train_start (phy_train_start[ch]),
          .phy_train_done  (phy_train_done_q[ch]),
          .seq_hold        (seq_hold[ch]),
          .seq_mreq_valid  (seq_mreq_valid[ch]),
          .seq_mreq_op     (seq_mreq_op[ch*5+:5]),
          .seq_mreq_bank   (seq_mreq_bank[ch*4+:4]),
          .seq_mreq_mra    (seq_mreq_mra[ch*8+:8]),
          .seq_mreq_mrop   (seq_mreq_mrop[ch*8+:8]),
          .seq_mreq_force  (seq_mreq_force[ch]),
          .seq_mreq_banks  (seq_mreq_banks[ch*16+:16]),
          .chan_slot_valid (chan_slot_valid[ch]),
          .chan_slot_maint (chan_slot_maint[ch]),
          .chan_slot_mreq  (chan_slot_mreq[ch*2+:2]),
          .chan_idle       (chan_idle[ch]),
          .chan_tm_idle    (chan_tm_idle[ch]),
          .seq_ref_prep    (seq_ref_prep[ch]),
          .ref_prep_done   (ref_prep_done[ch]),
          .seq_busy        (seq_busy),
          .seq_train_req   (seq_train_req[ch]),
          .seq_train_done  (seq_train_done[ch]),
          .ev_oos          (ev_oos[ch]),
          .st_oos          (st_oos[ch]),
          .st_pstate       (st_pstate[ch*2+:2]),
          .st_temp_code    (st_temp_code[ch*3+:3]),
          .ev_temp_high    (ev_temp_high[ch]),
          .st_train_busy   (st_train_busy[ch]),
          .ev_train_done   (ev_train_done[ch]),
          .st_ref_unmet    (st_ref_unmet[ch]),
          .ev_ref_unmet    (ev_ref_unmet[ch]),
          .st_prog_unmet   (st_prog_unmet[ch]),
          .ev_prog_unmet   (ev_prog_unmet[ch])
      );
    end
  endgenerate

endmodule
