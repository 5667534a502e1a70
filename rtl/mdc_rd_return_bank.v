// ============================================================================
// mdc_rd_return_bank.v : reorder-buffer bank and slot table of one channel
// ============================================================================

module mdc_rd_return_bank #(
    parameter CH_IW   = 1,
    parameter SLOTS   = 48,
    parameter SLOT_IW = 6
) (
    input wire clk,
    input wire rst_n,

    // Allocation at split
    output wire               slot_avail,
    output wire [SLOT_IW-1:0] slot_cand,
    input  wire               alloc_valid,
    input  wire               alloc_decerr,

    // Link from the previous chunk of the transaction
    input wire               link_wr,
    input wire [SLOT_IW-1:0] link_slot,
    input wire [  CH_IW-1:0] link_to_ch,
    input wire [SLOT_IW-1:0] link_to_slot,

    // Read data from the channel
    input  wire             rb_wr_valid,
    // Slot fields are seven bits wide, and a bank may need fewer
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [      6:0] rb_wr_bslot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [    255:0] rb_wr_data,
    input  wire             rb_wr_err,

    // Return side
    input  wire [SLOT_IW-1:0] look_slot,
    output wire               look_arrived,
    output wire [        1:0] look_resp,
    output wire               look_link_valid,
    output wire [  CH_IW-1:0] look_link_ch,
    output wire [SLOT_IW-1:0] look_link_slot,
    input  wire               rd_en,
    output wire [      255:0] rd_data,
    input  wire               release_valid,
    input  wire [SLOT_IW-1:0] release_slot
);

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam [1:0] RESP_DECERR = 2'b11;

  reg  [  SLOTS-1:0] arrived;
  reg  [  SLOTS-1:0] link_valid;
  reg  [        1:0] resp                                [0:SLOTS-1];
  reg  [  CH_IW-1:0] link_ch                             [0:SLOTS-1];
  reg  [SLOT_IW-1:0] link_to                             [0:SLOTS-1];

  wire [SLOT_IW-1:0] wr_slot = rb_wr_bslot[SLOT_IW-1:0];
  wire               do_alloc = alloc_valid & slot_avail;

  // ------------------------------------------------------------------------
  // Free slots
  // ------------------------------------------------------------------------
  mdc_port_slots #(
      .NUM  (SLOTS),
      .IDX_W(SLOT_IW)
  ) u_slots (
      .clk       (clk),
      .rst_n     (rst_n),
      .alloc     (do_alloc),
      .free_valid(release_valid),
      .free_idx  (release_slot),
      .avail     (slot_avail),
      .cand_idx  (slot_cand)
  );

  // ------------------------------------------------------------------------
  // Slot table
  // ------------------------------------------------------------------------
  genvar s;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          arrived[s]    <= 1'b0;
          link_valid[s] <= 1'b0;
          resp[s]       <= RESP_OKAY;
          link_ch[s]    <= {CH_IW{1'b0}};
          link_to[s]    <= {SLOT_IW{1'b0}};
        end else begin
          if (do_alloc && (slot_cand == s)) begin
            arrived[s]    <= alloc_decerr;
            link_valid[s] <= 1'b0;
            resp[s]       <= alloc_decerr ? RESP_DECERR : RESP_OKAY;
          end
          if (rb_wr_valid && (wr_slot == s)) begin
            arrived[s] <= 1'b1;
            resp[s]    <= rb_wr_err ? RESP_SLVERR : RESP_OKAY;
          end
          if (link_wr && (link_slot == s)) begin
            link_valid[s] <= 1'b1;
            link_ch[s]    <= link_to_ch;
            link_to[s]    <= link_to_slot;
          end
        end
      end
    end
  endgenerate

  assign look_arrived    = arrived[look_slot];
  assign look_resp       = resp[look_slot];
  assign look_link_valid = link_valid[look_slot];
  assign look_link_ch    = link_ch[look_slot];
  assign look_link_slot  = link_to[look_slot];

  // ------------------------------------------------------------------------
  // Data
  // ------------------------------------------------------------------------
  mdc_ram_1r1w #(
      .DEPTH (SLOTS),
      .WIDTH (256),
      .ADDR_W(SLOT_IW)
  ) u_buf (
      .clk    (clk),
      .wr_en  (rb_wr_valid),
      .wr_addr(wr_slot),
      .wr_data(rb_wr_data),
      .rd_en  (rd_en),
      .rd_addr(look_slot),
      .rd_data(rd_data)
  );

endmodule
