// ============================================================================
// mdc_hazard.v : cross-port same-address ordering of one channel
// ============================================================================

module mdc_hazard #(
    parameter RD_DEPTH = 16
) (
    input  wire         clk,
    input  wire         rst_n,

    // ------------------------------------------------------------------------
    // Front ends, port p at [p*W +: W]
    // ------------------------------------------------------------------------
    input  wire [  3:0] fe_rd_valid,
    output wire [  3:0] fe_rd_ready,
    input  wire [ 27:0] fe_rd_bslot,
    input  wire [ 15:0] fe_rd_bank,
    input  wire [ 63:0] fe_rd_row,
    input  wire [ 23:0] fe_rd_col,
    input  wire [  3:0] fe_wr_valid,
    output wire [  3:0] fe_wr_ready,
    input  wire [ 27:0] fe_wr_bslot,
    input  wire [ 15:0] fe_wr_bank,
    input  wire [ 63:0] fe_wr_row,
    input  wire [ 23:0] fe_wr_col,
    input  wire [  3:0] fe_wr_masked,

    // ------------------------------------------------------------------------
    // Heads offered to the QoS arbiter
    // ------------------------------------------------------------------------
    output wire [  3:0] hz_rd_valid,
    output wire [ 27:0] hz_rd_bslot,
    output wire [103:0] hz_rd_caddr,
    output wire [  3:0] hz_wr_valid,
    output wire [ 27:0] hz_wr_bslot,
    output wire [103:0] hz_wr_caddr,
    output wire [  3:0] hz_wr_masked,
    input  wire [  3:0] arb_rd_take,
    input  wire [  3:0] arb_wr_take
);

`include "mdc_defs.vh"

  localparam NP        = MDC_NUM_PORTS;
  localparam POOL      = MDC_WPOOL_SIZE;
  localparam IDX_W     = MDC_WPOOL_IDX_W;
  localparam CADDR_W   = MDC_CADDR_W;
  localparam SLOT_W    = MDC_SLOT_W;
  localparam PORT_W    = MDC_PORT_W;
  localparam RD_PTR_W  = $clog2(RD_DEPTH);
  localparam RD_CNT_W  = $clog2(RD_DEPTH + 1);

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function [NP-1:0] rr_pick;
    input [NP-1:0] request;
    input [PORT_W-1:0] start;
    integer offset;
    reg [PORT_W-1:0] port;
    reg found;
    begin
      rr_pick = {NP{1'b0}};
      found   = 1'b0;
      for (offset = 0; offset < NP; offset = offset + 1) begin
        port = start + offset[PORT_W-1:0];
        if (!found && request[port]) begin
          rr_pick[port] = 1'b1;
          found         = 1'b1;
        end
      end
    end
  endfunction

  function [PORT_W-1:0] port_of;
    input [NP-1:0] onehot;
    integer port;
    begin
      port_of = {PORT_W{1'b0}};
      for (port = 0; port < NP; port = port + 1) begin
        if (onehot[port]) port_of = port[PORT_W-1:0];
      end
    end
  endfunction

  function [IDX_W-1:0] encode;
    input [POOL-1:0] onehot;
    integer index;
    begin
      encode = {IDX_W{1'b0}};
      for (index = 0; index < POOL; index = index + 1) begin
        if (onehot[index]) encode = encode | index[IDX_W-1:0];
      end
    end
  endfunction

  function [IDX_W-1:0] pool_index;
    input [PORT_W-1:0] port;
    input [SLOT_W-1:0] bslot;
    begin
      pool_index = MDC_PORT_WPOOL_BASE[8*port+:IDX_W] + bslot[IDX_W-1:0];
    end
  endfunction

  // --------------------------------------------------------------------------
  // Accept, one read and one write per cycle
  // --------------------------------------------------------------------------
  reg  [  PORT_W-1:0] rd_rr_q;
  reg  [  PORT_W-1:0] wr_rr_q;
  wire [      NP-1:0] rd_space;
  wire [      NP-1:0] rd_grant;
  wire [      NP-1:0] wr_grant;
  wire [  PORT_W-1:0] rd_grant_port;
  wire [  PORT_W-1:0] wr_grant_port;
  wire [NP*RD_CNT_W-1:0] rd_count;

  reg                 accept_en_q;
  reg                 rd_s_valid;
  reg  [  PORT_W-1:0] rd_s_port;
  reg  [  SLOT_W-1:0] rd_s_bslot;
  reg  [ CADDR_W-1:0] rd_s_caddr;
  reg                 wr_s_valid;
  reg  [  PORT_W-1:0] wr_s_port;
  reg  [  SLOT_W-1:0] wr_s_bslot;
  reg  [ CADDR_W-1:0] wr_s_caddr;
  reg                 wr_s_masked;

  genvar gp;
  generate
    for (gp = 0; gp < NP; gp = gp + 1) begin : g_space
      wire [RD_CNT_W:0] used;
      assign used = {1'b0, rd_count[gp*RD_CNT_W+:RD_CNT_W]}
                  + {{RD_CNT_W{1'b0}}, rd_s_valid && (rd_s_port == gp)};
      assign rd_space[gp] = (used < RD_DEPTH);
    end
  endgenerate

  // Ready follows valid combinationally, so it is gated by a flop that is
  // cleared by reset. No chunk can then be accepted while the tracker is held.
  assign rd_grant      = accept_en_q ? rr_pick(fe_rd_valid & rd_space, rd_rr_q) : {NP{1'b0}};
  assign wr_grant      = accept_en_q ? rr_pick(fe_wr_valid, wr_rr_q) : {NP{1'b0}};
  assign rd_grant_port = port_of(rd_grant);
  assign wr_grant_port = port_of(wr_grant);
  assign fe_rd_ready   = rd_grant;
  assign fe_wr_ready   = wr_grant;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_en_q <= 1'b0;
      rd_rr_q     <= {PORT_W{1'b0}};
      wr_rr_q     <= {PORT_W{1'b0}};
      rd_s_valid  <= 1'b0;
      wr_s_valid  <= 1'b0;
    end else begin
      accept_en_q <= 1'b1;
      rd_s_valid <= |rd_grant;
      wr_s_valid <= |wr_grant;
      if (|rd_grant) rd_rr_q <= rd_grant_port + 1'b1;
      if (|wr_grant) wr_rr_q <= wr_grant_port + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (|rd_grant) begin
      rd_s_port  <= rd_grant_port;
      rd_s_bslot <= fe_rd_bslot[rd_grant_port*SLOT_W+:SLOT_W];
      rd_s_caddr <= {fe_rd_bank[rd_grant_port*MDC_BANK_W+:MDC_BANK_W],
                     fe_rd_row[rd_grant_port*MDC_ROW_W+:MDC_ROW_W],
                     fe_rd_col[rd_grant_port*MDC_COL_W+:MDC_COL_W]};
    end
    if (|wr_grant) begin
      wr_s_port   <= wr_grant_port;
      wr_s_bslot  <= fe_wr_bslot[wr_grant_port*SLOT_W+:SLOT_W];
      wr_s_caddr  <= {fe_wr_bank[wr_grant_port*MDC_BANK_W+:MDC_BANK_W],
                      fe_wr_row[wr_grant_port*MDC_ROW_W+:MDC_ROW_W],
                      fe_wr_col[wr_grant_port*MDC_COL_W+:MDC_COL_W]};
      wr_s_masked <= fe_wr_masked[wr_grant_port];
    end
  end

  // --------------------------------------------------------------------------
  // Write pool
  // --------------------------------------------------------------------------
  reg  [   POOL-1:0] pool_pending_q;
  reg  [   POOL-1:0] pool_youngest_q;
  reg  [   POOL-1:0] pool_dep_valid_q;
  reg  [   POOL-1:0] pool_masked_q;
  reg  [CADDR_W-1:0] pool_caddr_q   [0:POOL-1];
  reg  [  IDX_W-1:0] pool_dep_idx_q [0:POOL-1];

  reg                clr_valid_q;
  reg  [  IDX_W-1:0] clr_idx_q;
  wire [   POOL-1:0] clr_hot;

  assign clr_hot = clr_valid_q ? ({{(POOL - 1) {1'b0}}, 1'b1} << clr_idx_q) : {POOL{1'b0}};

  // --------------------------------------------------------------------------
  // Search for the youngest pending write
  // --------------------------------------------------------------------------
  // The entry named by the clear broadcast of this cycle is masked, because
  // its clear is applied only to entries already installed.
  wire [   POOL-1:0] searchable;
  reg  [   POOL-1:0] rd_match;
  reg  [   POOL-1:0] wr_match;
  wire               rd_dep_valid;
  wire [  IDX_W-1:0] rd_dep_idx;
  wire               wr_dep_valid;
  wire [  IDX_W-1:0] wr_dep_idx;
  wire [  IDX_W-1:0] wr_s_index;

  assign searchable = pool_pending_q & pool_youngest_q & ~clr_hot;

  integer entry;

  always @(*) begin
    for (entry = 0; entry < POOL; entry = entry + 1) begin
      rd_match[entry] = searchable[entry] && (pool_caddr_q[entry] == rd_s_caddr);
      wr_match[entry] = searchable[entry] && (pool_caddr_q[entry] == wr_s_caddr);
    end
  end

  assign rd_dep_valid = rd_s_valid && (|rd_match);
  assign rd_dep_idx   = encode(rd_match);
  assign wr_dep_valid = wr_s_valid && (|wr_match);
  assign wr_dep_idx   = encode(wr_match);
  assign wr_s_index   = pool_index(wr_s_port, wr_s_bslot);

  // --------------------------------------------------------------------------
  // Pool update: clear broadcast, then install
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_pending_q   <= {POOL{1'b0}};
      pool_youngest_q  <= {POOL{1'b0}};
      pool_dep_valid_q <= {POOL{1'b0}};
    end else begin
      pool_pending_q  <= pool_pending_q & ~clr_hot;
      pool_youngest_q <= pool_youngest_q & ~clr_hot;
      for (entry = 0; entry < POOL; entry = entry + 1) begin
        if (clr_valid_q && (pool_dep_idx_q[entry] == clr_idx_q)) begin
          pool_dep_valid_q[entry] <= 1'b0;
        end
      end
      if (wr_s_valid) begin
        pool_youngest_q                <= (pool_youngest_q & ~clr_hot & ~wr_match)
                                        | ({{(POOL - 1) {1'b0}}, 1'b1} << wr_s_index);
        pool_pending_q[wr_s_index]     <= 1'b1;
        pool_dep_valid_q[wr_s_index]   <= wr_dep_valid;
      end
    end
  end

  always @(posedge clk) begin
    if (wr_s_valid) begin
      pool_caddr_q[wr_s_index]   <= wr_s_caddr;
      pool_dep_idx_q[wr_s_index] <= wr_dep_idx;
      pool_masked_q[wr_s_index]  <= wr_s_masked;
    end
  end

  // --------------------------------------------------------------------------
  // Per-port queues and heads
  // --------------------------------------------------------------------------
  wire [NP*IDX_W-1:0] wr_head_index;
  wire [      NP-1:0] wr_head_present;

  generate
    for (gp = 0; gp < NP; gp = gp + 1) begin : g_port
      localparam integer WR_DEPTH = {24'd0, MDC_PORT_WR_SLOTS[8*gp+:8]};
      localparam integer WR_PTR_W = (WR_DEPTH > 1) ? $clog2(WR_DEPTH) : 1;
      localparam integer WR_CNT_W = $clog2(WR_DEPTH + 1);

      wire [SLOT_W-1:0] wr_head_bslot;
      wire [ IDX_W-1:0] head_index;

      mdc_hazard_rdq #(
          .DEPTH  (RD_DEPTH),
          .PTR_W  (RD_PTR_W),
          .CNT_W  (RD_CNT_W),
          .CADDR_W(CADDR_W),
          .SLOT_W (SLOT_W),
          .IDX_W  (IDX_W)
      ) u_rdq (
          .clk           (clk),
          .rst_n         (rst_n),
          .push_valid    (rd_s_valid && (rd_s_port == gp)),
          .push_bslot    (rd_s_bslot),
          .push_caddr    (rd_s_caddr),
          .push_dep_valid(rd_dep_valid),
          .push_dep_idx  (rd_dep_idx),
          .clr_valid     (clr_valid_q),
          .clr_idx       (clr_idx_q),
          .pop           (arb_rd_take[gp]),
          .head_valid    (hz_rd_valid[gp]),
          .head_bslot    (hz_rd_bslot[gp*SLOT_W+:SLOT_W]),
          .head_caddr    (hz_rd_caddr[gp*CADDR_W+:CADDR_W]),
          .count         (rd_count[gp*RD_CNT_W+:RD_CNT_W])
      );

      mdc_hazard_wrq #(
          .DEPTH (WR_DEPTH),
          .PTR_W (WR_PTR_W),
          .CNT_W (WR_CNT_W),
          .SLOT_W(SLOT_W)
      ) u_wrq (
          .clk         (clk),
          .rst_n       (rst_n),
          .push_valid  (wr_s_valid && (wr_s_port == gp)),
          .push_bslot  (wr_s_bslot),
          .pop         (arb_wr_take[gp]),
          .head_present(wr_head_present[gp]),
          .head_bslot  (wr_head_bslot)
      );

      assign head_index                       = pool_index(gp, wr_head_bslot);
      assign wr_head_index[gp*IDX_W+:IDX_W]   = head_index;
      assign hz_wr_valid[gp]                  = wr_head_present[gp] && !pool_dep_valid_q[head_index];
      assign hz_wr_bslot[gp*SLOT_W+:SLOT_W]   = wr_head_bslot;
      assign hz_wr_caddr[gp*CADDR_W+:CADDR_W] = pool_caddr_q[head_index];
      assign hz_wr_masked[gp]                 = pool_masked_q[head_index];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Clear broadcast of the write moved into the queue
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clr_valid_q <= 1'b0;
      clr_idx_q   <= {IDX_W{1'b0}};
    end else begin
      clr_valid_q <= |arb_wr_take;
      clr_idx_q   <= wr_head_index[port_of(arb_wr_take)*IDX_W+:IDX_W];
    end
  end

endmodule
