// ============================================================================
// mdc_qos_arb.v : per-channel QoS arbiter into the transaction queue
// ============================================================================

module mdc_qos_arb (
    input  wire         clk,
    input  wire         rst_n,

    // ------------------------------------------------------------------------
    // Configuration, port p at [32*p +: 32]
    // ------------------------------------------------------------------------
    input  wire [127:0] cfg_qos,
    input  wire         urgent_active,

    // ------------------------------------------------------------------------
    // Heads from the hazard tracker
    // ------------------------------------------------------------------------
    input  wire [  3:0] hz_rd_valid,
    input  wire [ 27:0] hz_rd_bslot,
    input  wire [103:0] hz_rd_caddr,
    input  wire [  3:0] hz_wr_valid,
    input  wire [ 27:0] hz_wr_bslot,
    input  wire [103:0] hz_wr_caddr,
    input  wire [  3:0] hz_wr_masked,
    output wire [  3:0] arb_rd_take,
    output wire [  3:0] arb_wr_take,

    // ------------------------------------------------------------------------
    // Queue insertion
    // ------------------------------------------------------------------------
    output wire         ins_valid,
    output wire         ins_write,
    output wire [  1:0] ins_port,
    output wire [  6:0] ins_bslot,
    output wire [  3:0] ins_bank,
    output wire [ 15:0] ins_row,
    output wire [  5:0] ins_col,
    output wire         ins_masked,
    input  wire         txq_acc_rd,
    input  wire         txq_acc_urg,
    input  wire         txq_acc_wr
);

`include "mdc_defs.vh"
`include "mdc_regmap.vh"

  localparam NP       = MDC_NUM_PORTS;
  localparam NREQ     = 2 * MDC_NUM_PORTS;
  localparam REQ_W    = 3;
  localparam SLOT_W   = MDC_SLOT_W;
  localparam CADDR_W  = MDC_CADDR_W;
  localparam WAIT_W   = 16;
  localparam TOKEN_W  = 16;
  localparam DISPLAY  = 2;
  localparam [TOKEN_W:0] ONE_CHUNK = 17'd256;

  // Requester k is port k/2, a write when k is odd
  function [NREQ-1:0] rr_pick;
    input [NREQ-1:0] request;
    input [REQ_W-1:0] start;
    integer offset;
    reg [REQ_W-1:0] index;
    reg found;
    begin
      rr_pick = {NREQ{1'b0}};
      found   = 1'b0;
      for (offset = 0; offset < NREQ; offset = offset + 1) begin
        index = start + offset[REQ_W-1:0];
        if (!found && request[index]) begin
          rr_pick[index] = 1'b1;
          found          = 1'b1;
        end
      end
    end
  endfunction

  function [REQ_W-1:0] req_of;
    input [NREQ-1:0] onehot;
    integer index;
    begin
      req_of = {REQ_W{1'b0}};
      for (index = 0; index < NREQ; index = index + 1) begin
        if (onehot[index]) req_of = index[REQ_W-1:0];
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Requests and admission
  // --------------------------------------------------------------------------
  wire [NREQ-1:0] head_valid;
  wire [NREQ-1:0] admit;
  wire [NREQ-1:0] urgent;
  wire [NREQ-1:0] candidate;
  wire [NREQ-1:0] with_tokens;
  reg  [NREQ-1:0] aged_q;
  wire [  NP-1:0] has_tokens;

  genvar gp;
  generate
    for (gp = 0; gp < NP; gp = gp + 1) begin : g_req
      assign head_valid[2*gp]    = hz_rd_valid[gp];
      assign head_valid[2*gp+1]  = hz_wr_valid[gp];
      assign urgent[2*gp]        = (gp == DISPLAY) && urgent_active;
      assign urgent[2*gp+1]      = 1'b0;
      assign admit[2*gp]         = urgent[2*gp] ? txq_acc_urg : txq_acc_rd;
      assign admit[2*gp+1]       = txq_acc_wr;
      assign with_tokens[2*gp]   = has_tokens[gp];
      assign with_tokens[2*gp+1] = has_tokens[gp];
    end
  endgenerate

  assign candidate = head_valid & admit;

  // --------------------------------------------------------------------------
  // Priority: aged, urgent display, with tokens, without tokens
  // --------------------------------------------------------------------------
  reg  [REQ_W-1:0] rr_q;
  wire [ NREQ-1:0] tier_aged;
  wire [ NREQ-1:0] tier_urgent;
  wire [ NREQ-1:0] tier_tokens;
  reg  [ NREQ-1:0] grant;
  wire [REQ_W-1:0] grant_req;

  assign tier_aged   = candidate & aged_q;
  assign tier_urgent = candidate & urgent;
  assign tier_tokens = candidate & with_tokens;

  always @(*) begin
    if (|tier_aged) begin
      grant = rr_pick(tier_aged, rr_q);
    end else if (|tier_urgent) begin
      grant = tier_urgent;
    end else if (|tier_tokens) begin
      grant = rr_pick(tier_tokens, rr_q);
    end else begin
      grant = rr_pick(candidate, rr_q);
    end
  end

  assign grant_req = req_of(grant);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_q <= {REQ_W{1'b0}};
    end else if (|grant) begin
      rr_q <= grant_req + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Grant outputs
  // --------------------------------------------------------------------------
  wire [         1:0] grant_port;
  wire [CADDR_W-1:0] grant_caddr;

  generate
    for (gp = 0; gp < NP; gp = gp + 1) begin : g_take
      assign arb_rd_take[gp] = grant[2*gp];
      assign arb_wr_take[gp] = grant[2*gp+1];
    end
  endgenerate

  assign grant_port  = grant_req[REQ_W-1:1];
  assign grant_caddr = grant_req[0] ? hz_wr_caddr[grant_port*CADDR_W+:CADDR_W]
                                    : hz_rd_caddr[grant_port*CADDR_W+:CADDR_W];

  assign ins_valid   = |grant;
  assign ins_write   = grant_req[0];
  assign ins_port    = grant_port;
  assign ins_bslot   = grant_req[0] ? hz_wr_bslot[grant_port*SLOT_W+:SLOT_W]
                                    : hz_rd_bslot[grant_port*SLOT_W+:SLOT_W];
  assign ins_bank    = grant_caddr[MDC_ROW_W+MDC_COL_W+:MDC_BANK_W];
  assign ins_row     = grant_caddr[MDC_COL_W+:MDC_ROW_W];
  assign ins_col     = grant_caddr[0+:MDC_COL_W];
  assign ins_masked  = grant_req[0] && hz_wr_masked[grant_port];

  // --------------------------------------------------------------------------
  // Head ages
  // --------------------------------------------------------------------------
  reg [WAIT_W-1:0] wait_q[0:NREQ-1];

  integer req;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (req = 0; req < NREQ; req = req + 1) begin
        wait_q[req] <= {WAIT_W{1'b0}};
      end
      aged_q <= {NREQ{1'b0}};
    end else begin
      for (req = 0; req < NREQ; req = req + 1) begin
        if (!head_valid[req] || grant[req]) begin
          wait_q[req] <= {WAIT_W{1'b0}};
          aged_q[req] <= 1'b0;
        end else begin
          if (wait_q[req] != {WAIT_W{1'b1}}) begin
            wait_q[req] <= wait_q[req] + 1'b1;
          end
          aged_q[req] <= (wait_q[req] >= cfg_qos[32*(req/2)+QOS_AGE_LSB+:WAIT_W]);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Token buckets
  // --------------------------------------------------------------------------
  // A grant is debited one cycle late to keep it off the bucket adder, so
  // the token test discounts the grant of the previous cycle.
  reg [TOKEN_W-1:0] token_q [0:NP-1];
  reg [     NP-1:0] debit_q;

  generate
    for (gp = 0; gp < NP; gp = gp + 1) begin : g_bucket
      wire [        7:0] rate;
      wire [        7:0] depth;
      wire [  TOKEN_W:0] cap;
      wire [  TOKEN_W:0] sum;
      wire [  TOKEN_W:0] filled;
      wire [TOKEN_W-1:0] chunks_needed;

      assign rate   = cfg_qos[32*gp+QOS_RATE_LSB+:8];
      assign depth  = cfg_qos[32*gp+QOS_DEPTH_LSB+:8];
      assign cap    = {1'b0, depth, 8'd0};
      assign sum    = {1'b0, token_q[gp]} + {9'd0, rate};
      assign filled = (sum > cap) ? cap : sum;

      assign chunks_needed  = debit_q[gp] ? 16'd512 : 16'd256;
      assign has_tokens[gp] = (token_q[gp] >= chunks_needed);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          token_q[gp] <= {TOKEN_W{1'b0}};
          debit_q[gp] <= 1'b0;
        end else begin
          debit_q[gp] <= arb_rd_take[gp] || arb_wr_take[gp];
          if (!debit_q[gp]) begin
            token_q[gp] <= filled[TOKEN_W-1:0];
          end else if (filled >= ONE_CHUNK) begin
            token_q[gp] <= filled[TOKEN_W-1:0] - ONE_CHUNK[TOKEN_W-1:0];
          end else begin
            token_q[gp] <= {TOKEN_W{1'b0}};
          end
        end
      end
    end
  endgenerate

endmodule
