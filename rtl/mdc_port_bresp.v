// ============================================================================
// mdc_port_bresp.v : write transaction ring and early write response
// ============================================================================

module mdc_port_bresp #(
    parameter NUM_CH = 2,
    parameter TXNS   = 16,
    parameter TXN_W  = 4
) (
    input wire clk,
    input wire rst_n,

    // Acceptance
    output wire             ins_ready,
    input  wire             ins_valid,
    input  wire [      5:0] ins_id,
    output wire [TXN_W-1:0] ins_txn,

    // Chunk progress
    input wire                    chunk_done,
    input wire [       TXN_W-1:0] chunk_txn,
    input wire                    chunk_normal,
    input wire                    chunk_decerr,
    input wire                    chunk_illegal,
    input wire                    chunk_last,
    input wire [      NUM_CH-1:0] entered,
    input wire [NUM_CH*TXN_W-1:0] entered_txn,

    // AXI write response
    output reg  [5:0] s_bid,
    output reg  [1:0] s_bresp,
    output reg        s_bvalid,
    input  wire       s_bready
);

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam [1:0] RESP_DECERR = 2'b11;
  localparam CNT_W = 9;

  reg  [TXN_W-1:0] head;
  reg  [TXN_W-1:0] tail;
  reg  [  TXN_W:0] used;
  reg  [ TXNS-1:0] done;
  reg  [ TXNS-1:0] decerr;
  reg  [ TXNS-1:0] illegal;
  reg  [CNT_W-1:0] pending                           [0:TXNS-1];
  reg  [      5:0] id                                [0:TXNS-1];

  wire [TXN_W-1:0] last_idx = TXNS[TXN_W-1:0] - 1'b1;

  assign ins_ready = (used != TXNS[TXN_W:0]);
  assign ins_txn   = tail;

  // ------------------------------------------------------------------------
  // Response release
  // ------------------------------------------------------------------------
  wire head_ready = (used != {(TXN_W + 1) {1'b0}}) & done[head] & (pending[head] == {CNT_W{1'b0}});
  wire b_load = head_ready & (~s_bvalid | s_bready);
  wire do_ins = ins_valid & ins_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head     <= {TXN_W{1'b0}};
      tail     <= {TXN_W{1'b0}};
      used     <= {(TXN_W + 1) {1'b0}};
      s_bvalid <= 1'b0;
    end else begin
      if (do_ins) begin
        tail <= (tail == last_idx) ? {TXN_W{1'b0}} : tail + 1'b1;
      end
      if (b_load) begin
        head <= (head == last_idx) ? {TXN_W{1'b0}} : head + 1'b1;
      end
      if (do_ins && !b_load) begin
        used <= used + 1'b1;
      end else if (!do_ins && b_load) begin
        used <= used - 1'b1;
      end
      if (b_load) begin
        s_bvalid <= 1'b1;
      end else if (s_bready) begin
        s_bvalid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (b_load) begin
      s_bid   <= id[head];
      s_bresp <= illegal[head] ? RESP_SLVERR : decerr[head] ? RESP_DECERR : RESP_OKAY;
    end
    if (do_ins) begin
      id[tail] <= ins_id;
    end
  end

  // ------------------------------------------------------------------------
  // Per-transaction chunk counts
  // ------------------------------------------------------------------------
  genvar t;
  generate
    for (t = 0; t < TXNS; t = t + 1) begin : g_txn
      wire          hit_chunk = chunk_done & (chunk_txn == t);
      reg     [1:0] enter_hits;
      integer       c;

      always @(*) begin
        enter_hits = 2'd0;
        for (c = 0; c < NUM_CH; c = c + 1) begin
          if (entered[c] && (entered_txn[c*TXN_W+:TXN_W] == t)) begin
            enter_hits = enter_hits + 2'd1;
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pending[t] <= {CNT_W{1'b0}};
          done[t]    <= 1'b0;
          decerr[t]  <= 1'b0;
          illegal[t] <= 1'b0;
        end else if (do_ins && (tail == t)) begin
          pending[t] <= {CNT_W{1'b0}};
          done[t]    <= 1'b0;
          decerr[t]  <= 1'b0;
          illegal[t] <= 1'b0;
        end else begin
          pending[t] <= pending[t] + {{(CNT_W - 1) {1'b0}}, hit_chunk & chunk_normal}
                                - {{(CNT_W - 2) {1'b0}}, enter_hits};
          if (hit_chunk && chunk_last) begin
            done[t] <= 1'b1;
          end
          if (hit_chunk && chunk_decerr) begin
            decerr[t] <= 1'b1;
          end
          if (hit_chunk && chunk_illegal) begin
            illegal[t] <= 1'b1;
          end
        end
      end
    end
  endgenerate

endmodule
