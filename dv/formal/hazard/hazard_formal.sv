// ============================================================================
// hazard_formal.sv : hazard tracker order and completeness harness
// ============================================================================

module hazard_formal #(
    parameter SETTLE = 4
) (
    input wire       clk,
    input wire [3:0] src_valid,
    input wire [3:0] src_row,
    input wire       take_req,
    input wire [1:0] take_sel
);

  // Ports 0 and 3 are driven, each with a read and a write source. Source s
  // is port PORT_OF[s] in direction s[0] (1 for writes).
  localparam SRCS = 4;
  localparam TAGS = 4;
  localparam CHUNKS = SRCS * TAGS;

  // ==========================================================================
  // Reset in the first cycle only
  // ==========================================================================

  wire rst_n;

  formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // ==========================================================================
  // Sources
  // ==========================================================================

  // A source holds its chunk until accepted. Chunk c is source c/TAGS with
  // tag c%TAGS, and the tag is the chunk's buffer slot.
  reg  [SRCS-1:0]   hold_q;
  reg  [SRCS-1:0]   hold_row_q;
  reg  [1:0]        next_tag_q [0:SRCS-1];
  reg  [1:0]        take_tag_q [0:SRCS-1];
  reg  [CHUNKS-1:0] live_q;
  reg  [CHUNKS-1:0] row_q;
  reg  [CHUNKS-1:0] before_q   [0:CHUNKS-1];
  reg  [CHUNKS-1:0] waited_q;

  wire [SRCS-1:0]   offer;
  wire [SRCS-1:0]   offer_row;
  wire [SRCS-1:0]   accept;
  wire [3:0]        fe_rd_valid;
  wire [3:0]        fe_rd_ready;
  wire [3:0]        fe_wr_valid;
  wire [3:0]        fe_wr_ready;
  wire [27:0]       fe_rd_bslot;
  wire [63:0]       fe_rd_row;
  wire [27:0]       fe_wr_bslot;
  wire [63:0]       fe_wr_row;

  genvar s;
  generate
    for (s = 0; s < SRCS; s = s + 1) begin : g_source
      localparam [1:0] PORT = (s >= 2) ? 2'd3 : 2'd0;
      wire [3:0] chunk = {s[1:0], next_tag_q[s]};
      assign offer[s] = rst_n && (hold_q[s] || (src_valid[s] && !live_q[chunk]));
      assign offer_row[s] = hold_q[s] ? hold_row_q[s] : src_row[s];
      if (s % 2 == 0) begin : g_read
        assign accept[s] = offer[s] && fe_rd_ready[PORT];
      end else begin : g_write
        assign accept[s] = offer[s] && fe_wr_ready[PORT];
      end
    end
  endgenerate

  assign fe_rd_valid = {offer[2], 2'b00, offer[0]};
  assign fe_wr_valid = {offer[3], 2'b00, offer[1]};
  assign fe_rd_bslot = {5'd0, next_tag_q[2], 14'd0, 5'd0, next_tag_q[0]};
  assign fe_wr_bslot = {5'd0, next_tag_q[3], 14'd0, 5'd0, next_tag_q[1]};
  assign fe_rd_row = {15'd0, offer_row[2], 32'd0, 15'd0, offer_row[0]};
  assign fe_wr_row = {15'd0, offer_row[3], 32'd0, 15'd0, offer_row[1]};

  // ==========================================================================
  // Tracker and arbiter model
  // ==========================================================================

  wire [3:0]   hz_rd_valid;
  wire [27:0]  hz_rd_bslot;
  wire [3:0]   hz_wr_valid;
  wire [27:0]  hz_wr_bslot;
  wire [3:0]   arb_rd_take;
  wire [3:0]   arb_wr_take;

  /* verilator lint_off PINCONNECTEMPTY */
  mdc_hazard #(
      .RD_DEPTH(4)
  ) u_hazard (
      .clk         (clk),
      .rst_n       (rst_n),
      .fe_rd_valid (fe_rd_valid),
      .fe_rd_ready (fe_rd_ready),
      .fe_rd_bslot (fe_rd_bslot),
      .fe_rd_bank  (16'd0),
      .fe_rd_row   (fe_rd_row),
      .fe_rd_col   (24'd0),
      .fe_wr_valid (fe_wr_valid),
      .fe_wr_ready (fe_wr_ready),
      .fe_wr_bslot (fe_wr_bslot),
      .fe_wr_bank  (16'd0),
      .fe_wr_row   (fe_wr_row),
      .fe_wr_col   (24'd0),
      .fe_wr_masked(4'd0),
      .hz_rd_valid (hz_rd_valid),
      .hz_rd_bslot (hz_rd_bslot),
      .hz_rd_caddr (),
      .hz_wr_valid (hz_wr_valid),
      .hz_wr_bslot (hz_wr_bslot),
      .hz_wr_caddr (),
      .hz_wr_masked(),
      .arb_rd_take (arb_rd_take),
      .arb_wr_take (arb_wr_take),
      .hz_chunk_pend()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Heads per source
  wire [SRCS-1:0] head_valid = {hz_wr_valid[3], hz_rd_valid[3], hz_wr_valid[0], hz_rd_valid[0]};
  wire [1:0]      head_tag   [0:SRCS-1];
  assign head_tag[0] = hz_rd_bslot[1:0];
  assign head_tag[1] = hz_wr_bslot[1:0];
  assign head_tag[2] = hz_rd_bslot[22:21];
  assign head_tag[3] = hz_wr_bslot[22:21];

  // The arbiter of the channel takes at most one head per cycle
  wire            take = rst_n && take_req && head_valid[take_sel];
  wire [SRCS-1:0] take_src = take ? (4'd1 << take_sel) : 4'd0;
  assign arb_rd_take = {take_src[2], 2'b00, take_src[0]};
  assign arb_wr_take = {take_src[3], 2'b00, take_src[1]};
  wire [3:0]      take_chunk = {take_sel, head_tag[take_sel]};

  // ==========================================================================
  // Reference records
  // ==========================================================================

  // Pending writes: the write chunks that are live
  reg [CHUNKS-1:0] write_mask;
  integer m;
  always @(*) begin
    for (m = 0; m < CHUNKS; m = m + 1) write_mask[m] = (m / TAGS) % 2 == 1;
  end

  integer i;
  integer j;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= {SRCS{1'b0}};
      live_q <= {CHUNKS{1'b0}};
      for (i = 0; i < SRCS; i = i + 1) begin
        next_tag_q[i] <= 2'd0;
        take_tag_q[i] <= 2'd0;
      end
    end else begin
      for (i = 0; i < SRCS; i = i + 1) begin
        hold_q[i]     <= offer[i] && !accept[i];
        hold_row_q[i] <= offer_row[i];
        if (accept[i]) begin
          next_tag_q[i] <= next_tag_q[i] + 2'd1;
          live_q[i*TAGS+next_tag_q[i]] <= 1'b1;
          row_q[i*TAGS+next_tag_q[i]] <= offer_row[i];
          waited_q[i*TAGS+next_tag_q[i]] <= |(live_q & write_mask & ~(take ? (16'd1 << take_chunk) : 16'd0) &
                                               ~(row_q ^ {CHUNKS{offer_row[i]}}));
          // Writes to the same chunk that are pending at arrival must go first
          for (j = 0; j < CHUNKS; j = j + 1) begin
            before_q[i*TAGS+next_tag_q[i]][j] <= live_q[j] && write_mask[j] && (row_q[j] == offer_row[i]) &&
                                                 !(take && (take_chunk == j));
          end
        end
        if (take_src[i]) take_tag_q[i] <= take_tag_q[i] + 2'd1;
      end

      // A taken chunk no longer holds anyone back, and its tag may come again
      if (take) begin
        live_q[take_chunk] <= 1'b0;
        for (j = 0; j < CHUNKS; j = j + 1) before_q[j][take_chunk] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // A taken chunk is queued, once, and in order for its port and direction
  wire [1:0] take_expected = take_tag_q[take_sel];
  a_once: assert property (@(posedge clk) !rst_n || !take || live_q[take_chunk]);
  a_port_order: assert property (@(posedge clk) !rst_n || !take || (head_tag[take_sel] == take_expected));

  // A chunk never passes a pending write to its address that arrived before it
  wire [CHUNKS-1:0] take_before = before_q[take_chunk];
  a_address_order: assert property (@(posedge clk) !rst_n || !take || ((take_before & live_q) == {CHUNKS{1'b0}}));

  // No chunk is lost: a source's oldest chunk, with nothing pending ahead of
  // it, is offered within SETTLE cycles
  generate
    for (s = 0; s < SRCS; s = s + 1) begin : g_present
      wire [3:0]        chunk = {s[1:0], take_tag_q[s]};
      wire [CHUNKS-1:0] ahead = before_q[chunk];
      wire              due = live_q[chunk] && ((ahead & live_q) == {CHUNKS{1'b0}});
      reg  [2:0]        wait_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wait_q <= 3'd0;
        end else begin
          wait_q <= (!due || head_valid[s]) ? 3'd0 : (wait_q == 3'd7) ? wait_q : wait_q + 3'd1;
        end
      end

      a_offered: assert property (@(posedge clk) !rst_n || (wait_q < SETTLE));
    end
  endgenerate

  // Reachability: a read that arrived behind a pending write to its address,
  // taken once that write has gone
  wire take_after_write = take && !take_sel[0] && waited_q[take_chunk];
  c_ordered: cover property (@(posedge clk) rst_n && take_after_write);
  c_full: cover property (@(posedge clk) rst_n && (live_q[7:4] == 4'hf));

endmodule
