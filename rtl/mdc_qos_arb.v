// ============================================================================
// mdc_qos_arb.v : per-channel QoS arbiter into the transaction queue
// ============================================================================

module mdc_qos_arb (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Configuration, port p at [32*p +: 32]
    // ------------------------------------------------------------------------
    input wire [127:0] cfg_qos,
    input wire         urgent_active,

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
    output wire        ins_valid,
    output wire        ins_write,
    output wire [ 1:0] ins_port,
    output wire [ 6:0] ins_bslot,
    output wire [ 3:0] ins_bank,
    output wire [15:0] ins_row,
    output wire [ 5:0] ins_col,
    output wire        ins_masked,
    input  wire        txq_acc_rd,
    input  wire        txq_acc_urg,
    input  wire        txq_acc_wr
);

  `include "mdc_defs.vh"
  `include "mdc_regmap.vh"

  localparam NP = MDC_NUM_PORTS;
  localparam NREQ = 2 * MDC_NUM_PORTS;
  localparam REQ_W = 3;
  localparam SLOT_W = MDC_SLOT_W;
  localparam CADDR_W = MDC_CADDR_W;
  localparam WAIT_W = 16;
  localparam TOKEN_W = 16;
  localparam DISPLAY = 2;
  localparam [TOKEN_W:0] ONE_CHUNK = 17'd256;

  // --------------------------------------------------------------------------
  // Requests and admission
  // --------------------------------------------------------------------------
  wire [NREQ-1:0] qos_head_valid;
  wire [NREQ-1:0] qos_admit;
  wire [NREQ-1:0] qos_urgent;
  wire [NREQ-1:0] qos_candidate;
  wire [NREQ-1:0] qos_with_tokens;
  wire [NREQ-1:0] qos_aged;
  wire [  NP-1:0] qos_has_tokens;

  genvar gp;
  generate
    for (gp = 0; gp < NP; gp = gp + 1) begin : g_req
      assign qos_head_valid[2*gp]    = hz_rd_valid[gp];
      assign qos_head_valid[2*gp+1]  = hz_wr_valid[gp];
      assign qos_urgent[2*gp]        = (gp == DISPLAY) && urgent_active;
      assign qos_urgent[2*gp+1]      = 1'b0;
      assign qos_admit[2*gp]         = qos_urgent[2*gp] ? txq_acc_urg : txq_acc_rd;
      assign qos_admit[2*gp+1]       = txq_acc_wr;
      assign qos_with_tokens[2*gp]   = qos_has_tokens[gp];
      assign qos_with_tokens[2*gp+1] = qos_has_tokens[gp];
    end
  endgenerate

  assign qos_candidate = qos_head_valid & qos_admit;

  // --------------------------------------------------------------------------
  // Priority: aged, urgent display, with tokens, without tokens
  // --------------------------------------------------------------------------
  // Requester k is port k/2, a write when k is odd. The order between every
  // pair of requesters is worked out from flops (tiers and round-robin
  // pointer) ahead of the head and admission inputs, which arrive late, so
  // only one AND-OR level lies between those inputs and the grant.
  reg  [REQ_W-1:0] qos_rr_q;
  wire [ NREQ-1:0] qos_grant;
  reg  [REQ_W-1:0] qos_grant_req;

  wire [1:0] qos_level[0:NREQ-1];
  wire [REQ_W-1:0] qos_distance[0:NREQ-1];

  genvar gi;
  genvar gj;
  generate
    for (gi = 0; gi < NREQ; gi = gi + 1) begin : g_level
      localparam [REQ_W-1:0] SELF = gi;
      assign qos_level[gi] = qos_aged[gi] ? 2'd3 :
          qos_urgent[gi] ? 2'd2 : qos_with_tokens[gi] ? 2'd1 : 2'd0;
      assign qos_distance[gi] = SELF - qos_rr_q;
    end

    for (gi = 0; gi < NREQ; gi = gi + 1) begin : g_grant
      wire [NREQ-1:0] beats;
      for (gj = 0; gj < NREQ; gj = gj + 1) begin : g_pair
        if (gj == gi) begin : g_self
          assign beats[gj] = 1'b1;
        end else begin : g_other
          assign beats[gj] = (qos_level[gi] > qos_level[gj]) ||
              ((qos_level[gi] == qos_level[gj]) && (qos_distance[gi] < qos_distance[gj]));
        end
      end
      assign qos_grant[gi] = qos_candidate[gi] && (&(beats | ~qos_candidate));
    end
  endgenerate

  integer k;
  always @(*) begin
    qos_grant_req = {REQ_W{1'b0}};
    for (k = 0; k < NREQ; k = k + 1) begin
      qos_grant_req = qos_grant_req | ({REQ_W{qos_grant[k]}} & k[REQ_W-1:0]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qos_rr_q <= {REQ_W{1'b0}};
    end else if (|qos_grant) begin
      qos_rr_q <= qos_grant_req + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Grant outputs
  // --------------------------------------------------------------------------
  // The insertion fields are an AND-OR of the one-hot grant, with no encode
  // and decode in between
  reg [CADDR_W-1:0] qos_grant_caddr;
  reg [ SLOT_W-1:0] qos_grant_bslot;
  reg               qos_grant_masked;

  always @(*) begin
    qos_grant_caddr  = {CADDR_W{1'b0}};
    qos_grant_bslot  = {SLOT_W{1'b0}};
    qos_grant_masked = 1'b0;
    for (k = 0; k < NP; k = k + 1) begin
      qos_grant_caddr = qos_grant_caddr |
          ({CADDR_W{qos_grant[2*k]}} & hz_rd_caddr[k*CADDR_W+:CADDR_W]) |
          ({CADDR_W{qos_grant[2*k+1]}} & hz_wr_caddr[k*CADDR_W+:CADDR_W]);
      qos_grant_bslot = qos_grant_bslot |
          ({SLOT_W{qos_grant[2*k]}} & hz_rd_bslot[k*SLOT_W+:SLOT_W]) |
          ({SLOT_W{qos_grant[2*k+1]}} & hz_wr_bslot[k*SLOT_W+:SLOT_W]);
      qos_grant_masked = qos_grant_masked | (qos_grant[2*k+1] & hz_wr_masked[k]);
    end
  end

  generate
    for (gp = 0; gp < NP; gp = gp + 1) begin : g_take
      assign arb_rd_take[gp] = qos_grant[2*gp];
      assign arb_wr_take[gp] = qos_grant[2*gp+1];
    end
  endgenerate

  assign ins_valid  = |qos_grant;
  assign ins_write  = qos_grant_req[0];
  assign ins_port   = qos_grant_req[REQ_W-1:1];
  assign ins_bslot  = qos_grant_bslot;
  assign ins_bank   = qos_grant_caddr[MDC_ROW_W+MDC_COL_W+:MDC_BANK_W];
  assign ins_row    = qos_grant_caddr[MDC_COL_W+:MDC_ROW_W];
  assign ins_col    = qos_grant_caddr[0+:MDC_COL_W];
  assign ins_masked = qos_grant_masked;

  // --------------------------------------------------------------------------
  // Head ages
  // --------------------------------------------------------------------------
  // Each age counts down from the limit, so a zero test replaces a compare
  // against the limit. A limit of 0 disables aging.
  generate
    for (gp = 0; gp < NREQ; gp = gp + 1) begin : g_age
      reg  [WAIT_W-1:0] qos_left_q;
      reg               qos_aged_q;
      wire [WAIT_W-1:0] limit;

      assign qos_aged[gp] = qos_aged_q;

      assign limit = cfg_qos[32*(gp>>1)+QOS_AGE_LSB+:WAIT_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          qos_left_q <= {WAIT_W{1'b0}};
          qos_aged_q <= 1'b0;
        end else if (!qos_head_valid[gp] || qos_grant[gp]) begin
          qos_left_q <= limit;
          qos_aged_q <= 1'b0;
        end else begin
          if (qos_left_q != {WAIT_W{1'b0}}) begin
            qos_left_q <= qos_left_q - 1'b1;
          end
          qos_aged_q <= (qos_left_q == {WAIT_W{1'b0}}) && (limit != {WAIT_W{1'b0}});
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Token buckets
  // --------------------------------------------------------------------------
  // A grant is debited one cycle late to keep it off the bucket adder, so
  // the token test discounts the grant of the previous cycle.
  //
  // DEPTH limits a bucket only while its port has no head. A port whose head
  // waits keeps its credit up to the counter range, so a full queue or a
  // higher class cannot take RATE from a port that has work. The head
  // presence arrives late and only drives the last mux.
  localparam [TOKEN_W:0] TOKEN_MAX = {1'b0, {TOKEN_W{1'b1}}};

  generate
    for (gp = 0; gp < NP; gp = gp + 1) begin : g_bucket
      wire [        7:0] rate;
      wire [        7:0] depth;
      wire [  TOKEN_W:0] cap;
      wire [  TOKEN_W:0] sum;
      wire [  TOKEN_W:0] held;
      wire [  TOKEN_W:0] idle;
      wire [  TOKEN_W:0] filled;
      wire               busy;
      wire [TOKEN_W-1:0] chunks_needed;
      reg  [TOKEN_W-1:0] qos_token_q;
      reg                qos_debit_q;

      assign rate   = cfg_qos[32*gp+QOS_RATE_LSB+:8];
      assign depth  = cfg_qos[32*gp+QOS_DEPTH_LSB+:8];
      assign cap    = {1'b0, depth, 8'd0};
      assign sum    = {1'b0, qos_token_q} + {9'd0, rate};
      assign held   = (sum > TOKEN_MAX) ? TOKEN_MAX : sum;
      assign idle   = (sum > cap) ? cap : sum;
      assign busy   = qos_head_valid[2*gp] | qos_head_valid[2*gp+1];
      assign filled = busy ? held : idle;

      assign chunks_needed  = qos_debit_q ? 16'd512 : 16'd256;
      assign qos_has_tokens[gp] = (qos_token_q >= chunks_needed);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          qos_token_q <= {TOKEN_W{1'b0}};
          qos_debit_q <= 1'b0;
        end else begin
          qos_debit_q <= arb_rd_take[gp] || arb_wr_take[gp];
          if (!qos_debit_q) begin
            qos_token_q <= filled[TOKEN_W-1:0];
          end else if (filled >= ONE_CHUNK) begin
            qos_token_q <= filled[TOKEN_W-1:0] - ONE_CHUNK[TOKEN_W-1:0];
          end else begin
            qos_token_q <= {TOKEN_W{1'b0}};
          end
        end
      end
    end
  endgenerate

endmodule
