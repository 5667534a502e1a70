// ============================================================================
// mdc_hazard.v : cross-port same-address ordering of one channel
// ============================================================================

module mdc_hazard #(
    parameter RD_DEPTH = 16
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Front ends, port p at [p*W +: W]
    // ------------------------------------------------------------------------
    input  wire [ 3:0] fe_rd_valid,
    output wire [ 3:0] fe_rd_ready,
    input  wire [27:0] fe_rd_bslot,
    input  wire [15:0] fe_rd_bank,
    input  wire [63:0] fe_rd_row,
    input  wire [23:0] fe_rd_col,
    input  wire [ 3:0] fe_wr_valid,
    output wire [ 3:0] fe_wr_ready,
    input  wire [27:0] fe_wr_bslot,
    input  wire [15:0] fe_wr_bank,
    input  wire [63:0] fe_wr_row,
    input  wire [23:0] fe_wr_col,
    input  wire [ 3:0] fe_wr_masked,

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
    input  wire [  3:0] arb_wr_take,

    // ------------------------------------------------------------------------
    // Chunks held, one cycle late
    // ------------------------------------------------------------------------
    output reg hz_chunk_pend
);

  `include "mdc_defs.vh"

  localparam NP = MDC_NUM_PORTS;
  localparam POOL = MDC_WPOOL_SIZE;
  localparam IDX_W = MDC_WPOOL_IDX_W;
  localparam CADDR_W = MDC_CADDR_W;
  localparam SLOT_W = MDC_SLOT_W;
  localparam PORT_W = MDC_PORT_W;
  localparam RD_PTR_W = $clog2(RD_DEPTH);
  localparam RD_CNT_W = $clog2(RD_DEPTH + 1);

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
  reg  [     PORT_W-1:0] hz_rd_rr_q;
  reg  [     PORT_W-1:0] hz_wr_rr_q;
  wire [         NP-1:0] hz_rd_space;
  wire [         NP-1:0] hz_rd_grant;
  wire [         NP-1:0] hz_wr_grant;
  wire [     PORT_W-1:0] hz_rd_grant_port;
  wire [     PORT_W-1:0] hz_wr_grant_port;
  wire [NP*RD_CNT_W-1:0] hz_rd_count;

  reg                    hz_accept_en_q;
  reg                    hz_rd_s_valid;
  reg  [     PORT_W-1:0] hz_rd_s_port;
  reg  [     SLOT_W-1:0] hz_rd_s_bslot;
  reg  [    CADDR_W-1:0] hz_rd_s_caddr;
  reg                    hz_wr_s_valid;
  reg  [     PORT_W-1:0] hz_wr_s_port;
  reg  [     SLOT_W-1:0] hz_wr_s_bslot;
  reg  [    CADDR_W-1:0] hz_wr_s_caddr;
  reg                    hz_wr_s_masked;

  genvar gp;
  generate
    for (gp = 0; gp < NP; gp = gp + 1) begin : g_space
      wire [RD_CNT_W:0] used;
      assign used = {1'b0, hz_rd_count[gp*RD_CNT_W+:RD_CNT_W]}
                  + {{RD_CNT_W{1'b0}}, hz_rd_s_valid && (hz_rd_s_port == gp)};
      assign hz_rd_space[gp] = (used < RD_DEPTH);
    end
  endgenerate

  // Ready follows valid combinationally, so it is gated by a flop that is
  // cleared by reset. No chunk can then be accepted while the tracker is held.
  assign hz_rd_grant = hz_accept_en_q ? rr_pick(fe_rd_valid & hz_rd_space, hz_rd_rr_q) : {NP{1'b0}};
  assign hz_wr_grant = hz_accept_en_q ? rr_pick(fe_wr_valid, hz_wr_rr_q) : {NP{1'b0}};
  assign hz_rd_grant_port = port_of(hz_rd_grant);
  assign hz_wr_grant_port = port_of(hz_wr_grant);
  assign fe_rd_ready = hz_rd_grant;
  assign fe_wr_ready = hz_wr_grant;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hz_accept_en_q <= 1'b0;
      hz_rd_rr_q     <= {PORT_W{1'b0}};
      hz_wr_rr_q     <= {PORT_W{1'b0}};
      hz_rd_s_valid  <= 1'b0;
      hz_wr_s_valid  <= 1'b0;
    end else begin
      hz_accept_en_q <= 1'b1;
      hz_rd_s_valid  <= |hz_rd_grant;
      hz_wr_s_valid  <= |hz_wr_grant;
      if (|hz_rd_grant) hz_rd_rr_q <= hz_rd_grant_port + 1'b1;
      if (|hz_wr_grant) hz_wr_rr_q <= hz_wr_grant_port + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (|hz_rd_grant) begin
      hz_rd_s_port <= hz_rd_grant_port;
      hz_rd_s_bslot <= fe_rd_bslot[hz_rd_grant_port*SLOT_W+:SLOT_W];
      hz_rd_s_caddr <= {
        fe_rd_bank[hz_rd_grant_port*MDC_BANK_W+:MDC_BANK_W],
        fe_rd_row[hz_rd_grant_port*MDC_ROW_W+:MDC_ROW_W],
        fe_rd_col[hz_rd_grant_port*MDC_COL_W+:MDC_COL_W]
      };
    end
    if (|hz_wr_grant) begin
      hz_wr_s_port <= hz_wr_grant_port;
      hz_wr_s_bslot <= fe_wr_bslot[hz_wr_grant_port*SLOT_W+:SLOT_W];
      hz_wr_s_caddr <= {
        fe_wr_bank[hz_wr_grant_port*MDC_BANK_W+:MDC_BANK_W],
        fe_wr_row[hz_wr_grant_port*MDC_ROW_W+:MDC_ROW_W],
        fe_wr_col[hz_wr_grant_port*MDC_COL_W+:MDC_COL_W]
      };
      hz_wr_s_masked <= fe_wr_masked[hz_wr_grant_port];
    end
  end

  // --------------------------------------------------------------------------
  // Write pool
  // --------------------------------------------------------------------------
  reg  [   POOL-1:0] hz_pool_pending_q;
  reg  [   POOL-1:0] hz_pool_youngest_q;
  reg  [   POOL-1:0] hz_pool_dep_valid_q;
  reg  [   POOL-1:0] hz_pool_masked_q;
  reg  [CADDR_W-1:0] hz_pool_caddr_q     [0:POOL-1];
  reg  [  IDX_W-1:0] hz_pool_dep_idx_q   [0:POOL-1];

  reg                hz_clr_valid_q;
  reg  [  IDX_W-1:0] hz_clr_idx_q;
  wire [   POOL-1:0] hz_clr_hot;

  assign hz_clr_hot = hz_clr_valid_q ? ({{(POOL - 1) {1'b0}}, 1'b1} << hz_clr_idx_q) : {POOL{1'b0}};

  // --------------------------------------------------------------------------
  // Search for the youngest pending write
  // --------------------------------------------------------------------------
  // The entry named by the clear broadcast of this cycle is masked, because
  // its clear is applied only to entries already installed.
  wire [ POOL-1:0] hz_searchable;
  wire [ POOL-1:0] hz_rd_match;
  wire [ POOL-1:0] hz_wr_match;
  wire             hz_rd_dep_valid;
  wire [IDX_W-1:0] hz_rd_dep_idx;
  wire             hz_wr_dep_valid;
  wire [IDX_W-1:0] hz_wr_dep_idx;
  wire [IDX_W-1:0] hz_wr_s_index;

  assign hz_searchable = hz_pool_pending_q & hz_pool_youngest_q & ~hz_clr_hot;

  wire [POOL-1:0] hz_dep_cleared;

  genvar ge;
  generate
    for (ge = 0; ge < POOL; ge = ge + 1) begin : g_entry
      assign hz_rd_match[ge]    = hz_searchable[ge] && (hz_pool_caddr_q[ge] == hz_rd_s_caddr);
      assign hz_wr_match[ge]    = hz_searchable[ge] && (hz_pool_caddr_q[ge] == hz_wr_s_caddr);
      assign hz_dep_cleared[ge] = hz_clr_valid_q && (hz_pool_dep_idx_q[ge] == hz_clr_idx_q);
    end
  endgenerate

  assign hz_rd_dep_valid = hz_rd_s_valid && (|hz_rd_match);
  assign hz_rd_dep_idx   = encode(hz_rd_match);
  assign hz_wr_dep_valid = hz_wr_s_valid && (|hz_wr_match);
  assign hz_wr_dep_idx   = encode(hz_wr_match);
  assign hz_wr_s_index   = pool_index(hz_wr_s_port, hz_wr_s_bslot);

  // --------------------------------------------------------------------------
  // Pool update: clear broadcast, then install
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hz_pool_pending_q   <= {POOL{1'b0}};
      hz_pool_youngest_q  <= {POOL{1'b0}};
      hz_pool_dep_valid_q <= {POOL{1'b0}};
    end else begin
      hz_pool_pending_q   <= hz_pool_pending_q & ~hz_clr_hot;
      hz_pool_youngest_q  <= hz_pool_youngest_q & ~hz_clr_hot;
      hz_pool_dep_valid_q <= hz_pool_dep_valid_q & ~hz_dep_cleared;
      if (hz_wr_s_valid) begin
        hz_pool_youngest_q                <= (hz_pool_youngest_q & ~hz_clr_hot & ~hz_wr_match)
                                        | ({{(POOL - 1) {1'b0}}, 1'b1} << hz_wr_s_index);
        hz_pool_pending_q[hz_wr_s_index] <= 1'b1;
        hz_pool_dep_valid_q[hz_wr_s_index] <= hz_wr_dep_valid;
      end
    end
  end

  always @(posedge clk) begin
    if (hz_wr_s_valid) begin
      hz_pool_caddr_q[hz_wr_s_index]   <= hz_wr_s_caddr;
      hz_pool_dep_idx_q[hz_wr_s_index] <= hz_wr_dep_idx;
      hz_pool_masked_q[hz_wr_s_index]  <= hz_wr_s_masked;
    end
  end

  // --------------------------------------------------------------------------
  // Per-port queues and heads
  // --------------------------------------------------------------------------
  wire [NP*IDX_W-1:0] hz_wr_head_index;
  wire [      NP-1:0] hz_wr_head_present;

  generate
    for (gp = 0; gp < NP; gp = gp + 1) begin : g_port
      localparam integer WR_DEPTH = {24'd0, MDC_PORT_WR_SLOTS[8*gp+:8]};
      localparam integer WR_PTR_W = (WR_DEPTH > 1) ? $clog2(WR_DEPTH) : 1;
      localparam integer WR_CNT_W = $clog2(WR_DEPTH + 1);
      localparam [IDX_W-1:0] WR_BASE = MDC_PORT_WPOOL_BASE[8*gp+:IDX_W];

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
          .push_valid    (hz_rd_s_valid && (hz_rd_s_port == gp)),
          .push_bslot    (hz_rd_s_bslot),
          .push_caddr    (hz_rd_s_caddr),
          .push_dep_valid(hz_rd_dep_valid),
          .push_dep_idx  (hz_rd_dep_idx),
          .clr_valid     (hz_clr_valid_q),
          .clr_idx       (hz_clr_idx_q),
          .pop           (arb_rd_take[gp]),
          .head_valid    (hz_rd_valid[gp]),
          .head_bslot    (hz_rd_bslot[gp*SLOT_W+:SLOT_W]),
          .head_caddr    (hz_rd_caddr[gp*CADDR_W+:CADDR_W]),
          .count         (hz_rd_count[gp*RD_CNT_W+:RD_CNT_W])
      );

      mdc_hazard_wrq #(
          .DEPTH (WR_DEPTH),
          .PTR_W (WR_PTR_W),
          .CNT_W (WR_CNT_W),
          .SLOT_W(SLOT_W)
      ) u_wrq (
          .clk         (clk),
          .rst_n       (rst_n),
          .push_valid  (hz_wr_s_valid && (hz_wr_s_port == gp)),
          .push_bslot  (hz_wr_s_bslot),
          .pop         (arb_wr_take[gp]),
          .head_present(hz_wr_head_present[gp]),
          .head_bslot  (wr_head_bslot)
      );

      // Only the slot bits of this port index the pool, so each head reads
      // through a mux over its own entries rather than all of them.
      assign head_index = WR_BASE + {{(IDX_W - WR_PTR_W) {1'b0}}, wr_head_bslot[WR_PTR_W-1:0]};
      assign hz_wr_head_index[gp*IDX_W+:IDX_W] = head_index;
      assign hz_wr_valid[gp] = hz_wr_head_present[gp] && !hz_pool_dep_valid_q[head_index];
      assign hz_wr_bslot[gp*SLOT_W+:SLOT_W] = wr_head_bslot;
      assign hz_wr_caddr[gp*CADDR_W+:CADDR_W] = hz_pool_caddr_q[head_index];
      assign hz_wr_masked[gp] = hz_pool_masked_q[head_index];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Held chunks
  // --------------------------------------------------------------------------
  // Every held chunk sits in a search register or a queue, and a queue holds
  // its head until the cycle the arbiter inserts it, so the term is built
  // from flops alone.
  wire [NP-1:0] hz_rd_present;

  generate
    for (gp = 0; gp < NP; gp = gp + 1) begin : g_present
      assign hz_rd_present[gp] = (hz_rd_count[gp*RD_CNT_W+:RD_CNT_W] != {RD_CNT_W{1'b0}});
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hz_chunk_pend <= 1'b0;
    end else begin
      hz_chunk_pend <= hz_rd_s_valid || hz_wr_s_valid || (|hz_rd_present) || (|hz_wr_head_present);
    end
  end

  // --------------------------------------------------------------------------
  // Clear broadcast of the write moved into the queue
  // --------------------------------------------------------------------------
  wire [ IDX_W-1:0] hz_clr_idx_d;
  wire [PORT_W-1:0] hz_take_port;

  assign hz_take_port = port_of(arb_wr_take);
  assign hz_clr_idx_d = hz_wr_head_index[hz_take_port*IDX_W+:IDX_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hz_clr_valid_q <= 1'b0;
      hz_clr_idx_q   <= {IDX_W{1'b0}};
    end else begin
      hz_clr_valid_q <= |arb_wr_take;
      hz_clr_idx_q   <= hz_clr_idx_d;
    end
  end

endmodule
