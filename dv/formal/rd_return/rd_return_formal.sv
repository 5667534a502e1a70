// ============================================================================
// rd_return_formal.sv : read return order and completion harness
// ============================================================================

module rd_return_formal #(
    parameter TXNS    = 4,
    parameter TXN_W   = 2,
    parameter SLOTS   = 4,
    parameter SLOT_IW = 2,
    parameter DRAIN   = 48,
    parameter GAP     = 16
) (
    input wire       clk,
    input wire       ar_valid,
    input wire       ar_id,
    input wire [2:0] ar_len,
    input wire       split_go,
    input wire       split_ch,
    input wire       split_decerr,
    input wire [1:0] deliver_valid,
    input wire [3:0] deliver_slot,
    input wire       rready
);

  localparam NUM_CH = 2;
  localparam DATA_W = 64;
  localparam TAG_W = 5;
  localparam RECS = 2 * TXNS;
  localparam REC_W = TXN_W + 1;
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_DECERR = 2'b11;

  // ==========================================================================
  // Reset in the first cycle only
  // ==========================================================================

  wire rst_n;

  formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // ==========================================================================
  // Unit
  // ==========================================================================

  wire                     txn_avail;
  wire [TXN_W-1:0]         txn_cand;
  wire [NUM_CH-1:0]        slot_avail;
  wire [NUM_CH*7-1:0]      slot_cand;
  wire                     ins_valid;
  wire                     alloc_valid;
  wire [TXN_W-1:0]         alloc_txn;
  wire                     alloc_first;
  wire                     alloc_last;
  wire [NUM_CH-1:0]        rb_wr_valid;
  wire [NUM_CH*7-1:0]      rb_wr_bslot;
  wire [NUM_CH*256-1:0]    rb_wr_data;
  wire [5:0]               s_rid;
  wire [DATA_W-1:0]        s_rdata;
  wire [1:0]               s_rresp;
  wire                     s_rlast;
  wire                     s_rvalid;

  mdc_rd_return #(
      .NUM_CH (NUM_CH),
      .CH_IW  (1),
      .DATA_W (DATA_W),
      .TXNS   (TXNS),
      .TXN_W  (TXN_W),
      .SLOTS  (SLOTS),
      .SLOT_IW(SLOT_IW)
  ) u_rd_return (
      .clk          (clk),
      .rst_n        (rst_n),
      .txn_avail    (txn_avail),
      .txn_cand     (txn_cand),
      .ins_valid    (ins_valid),
      .ins_id       ({5'd0, ar_id}),
      .ins_addr_lo  (5'd0),
      .ins_len      ({5'd0, ar_len}),
      .ins_size     (3'd3),
      .ins_burst    (2'b01),
      .slot_avail   (slot_avail),
      .slot_cand    (slot_cand),
      .alloc_valid  (alloc_valid),
      .alloc_txn    (alloc_txn),
      .alloc_first  (alloc_first),
      .alloc_last   (alloc_last),
      .alloc_illegal(1'b0),
      .alloc_decerr (split_decerr),
      .alloc_ch     (split_ch),
      .rb_wr_valid  (rb_wr_valid),
      .rb_wr_bslot  (rb_wr_bslot),
      .rb_wr_data   (rb_wr_data),
      .rb_wr_err    (2'b00),
      .s_rid        (s_rid),
      .s_rdata      (s_rdata),
      .s_rresp      (s_rresp),
      .s_rlast      (s_rlast),
      .s_rvalid     (s_rvalid),
      .s_rready     (rready)
  );

  // ==========================================================================
  // Accepted transactions
  // ==========================================================================

  // Each transaction is tagged with its ID and its count among the accepted
  // transactions of that ID. Eight-byte beats from address 0 make one chunk
  // for a length up to 3 and two above. The records are the harness's own,
  // because the unit may reuse a table entry before the R burst ends.
  reg  [2:0]       acc_count_q [0:1];
  reg  [2:0]       done_count_q[0:1];
  reg  [RECS-1:0]  rec_live_q;
  reg              rec_id_q    [0:RECS-1];
  reg  [2:0]       rec_k_q     [0:RECS-1];
  reg  [2:0]       rec_len_q   [0:RECS-1];
  reg  [1:0]       rec_dec_q   [0:RECS-1];

  // First free record
  wire [REC_W-1:0] rec_free;
  wire             rec_full;

  formal_first_free #(
      .NUM  (RECS),
      .IDX_W(REC_W)
  ) u_rec_free (
      .used (rec_live_q),
      .index(rec_free),
      .full (rec_full)
  );

  assign ins_valid = rst_n && ar_valid && txn_avail && !rec_full;

  // Splitter model: whole transactions in acceptance order
  reg  [TXN_W-1:0] split_fifo_q[0:TXNS-1];
  reg  [REC_W-1:0] split_rec_q [0:TXNS-1];
  reg  [2:0]       split_count_q;
  reg              split_chunk_q;
  wire [REC_W-1:0] split_rec = split_rec_q[0];
  wire             split_two = rec_len_q[split_rec][2];
  wire             split_ch_avail = split_ch ? slot_avail[1] : slot_avail[0];
  wire [SLOT_IW-1:0] split_slot = split_ch ? slot_cand[7+:SLOT_IW] : slot_cand[0+:SLOT_IW];

  assign alloc_valid = rst_n && split_go && (split_count_q != 3'd0) && split_ch_avail;
  assign alloc_txn   = split_fifo_q[0];
  assign alloc_first = !split_chunk_q;
  assign alloc_last  = split_chunk_q || !split_two;
  wire   split_pop   = alloc_valid && alloc_last;

  // Chunks whose data is still due, with their tags
  reg  [SLOTS-1:0] pend_q [0:NUM_CH-1];
  reg  [TAG_W-1:0] tag_q  [0:NUM_CH*SLOTS-1];

  genvar ch;
  generate
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin : g_deliver
      wire [SLOT_IW-1:0] slot = deliver_slot[ch*2+:SLOT_IW];
      wire [TAG_W-1:0]   tag = tag_q[ch*SLOTS+slot];
      wire [63:0]        lane = {{(64 - TAG_W) {1'b0}}, tag};
      assign rb_wr_valid[ch] = rst_n && deliver_valid[ch] && pend_q[ch][slot];
      assign rb_wr_bslot[ch*7+:7] = {{(7 - SLOT_IW) {1'b0}}, slot};
      assign rb_wr_data[ch*256+:256] = {lane, lane, lane, lane};
    end
  endgenerate

  // ==========================================================================
  // R channel
  // ==========================================================================

  wire             r_beat = s_rvalid && rready;
  reg              in_burst_q;
  reg              burst_id_q;
  reg  [2:0]       beat_q;
  wire             r_id = s_rid[0];
  wire [2:0]       r_k = done_count_q[r_id];

  // The transaction that the ID order makes next for this ID
  reg  [REC_W-1:0] exp_rec;
  reg              exp_found;
  integer t;
  always @(*) begin
    exp_rec   = {REC_W{1'b0}};
    exp_found = 1'b0;
    for (t = 0; t < RECS; t = t + 1) begin
      if (rec_live_q[t] && (rec_id_q[t] == r_id) && (rec_k_q[t] == r_k) && (s_rid[5:1] == 5'd0)) begin
        exp_rec   = t[REC_W-1:0];
        exp_found = 1'b1;
      end
    end
  end

  wire             beat_chunk = beat_q[2];
  wire             exp_dec = rec_dec_q[exp_rec][beat_chunk];
  wire [TAG_W-1:0] exp_tag = {r_id, r_k, beat_chunk};
  wire             exp_last = (beat_q == rec_len_q[exp_rec]);

  // ==========================================================================
  // Harness state
  // ==========================================================================

  integer i;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_count_q[0]  <= 3'd0;
      acc_count_q[1]  <= 3'd0;
      done_count_q[0] <= 3'd0;
      done_count_q[1] <= 3'd0;
      rec_live_q      <= {RECS{1'b0}};
      split_count_q   <= 3'd0;
      split_chunk_q   <= 1'b0;
      pend_q[0]       <= {SLOTS{1'b0}};
      pend_q[1]       <= {SLOTS{1'b0}};
      in_burst_q      <= 1'b0;
      burst_id_q      <= 1'b0;
      beat_q          <= 3'd0;
    end else begin
      if (ins_valid) begin
        acc_count_q[ar_id]   <= acc_count_q[ar_id] + 3'd1;
        rec_live_q[rec_free] <= 1'b1;
        rec_id_q[rec_free]   <= ar_id;
        rec_k_q[rec_free]    <= acc_count_q[ar_id];
        rec_len_q[rec_free]  <= ar_len;
      end

      // Split queue
      if (alloc_valid) begin
        rec_dec_q[split_rec][split_chunk_q] <= split_decerr;
        pend_q[split_ch][split_slot] <= !split_decerr;
        tag_q[split_ch*SLOTS+split_slot] <= {rec_id_q[split_rec], rec_k_q[split_rec], split_chunk_q};
        split_chunk_q <= !alloc_last;
      end
      if (split_pop) begin
        for (i = 0; i < TXNS - 1; i = i + 1) begin
          split_fifo_q[i] <= split_fifo_q[i+1];
          split_rec_q[i]  <= split_rec_q[i+1];
        end
      end
      if (ins_valid) begin
        split_fifo_q[split_count_q-{2'd0, split_pop}] <= txn_cand;
        split_rec_q[split_count_q-{2'd0, split_pop}]  <= rec_free;
      end
      split_count_q <= split_count_q + {2'd0, ins_valid} - {2'd0, split_pop};

      for (i = 0; i < NUM_CH; i = i + 1) begin
        if (rb_wr_valid[i]) pend_q[i][rb_wr_bslot[i*7+:SLOT_IW]] <= 1'b0;
      end

      // Bursts
      if (r_beat) begin
        in_burst_q <= !s_rlast;
        burst_id_q <= r_id;
        beat_q     <= s_rlast ? 3'd0 : beat_q + 3'd1;
        if (s_rlast) begin
          done_count_q[r_id] <= done_count_q[r_id] + 3'd1;
          rec_live_q[exp_rec] <= 1'b0;
        end
      end
    end
  end

  // R outputs held while stalled
  reg        stall_q;
  reg  [5:0] stall_id_q;
  reg  [4:0] stall_data_q;
  reg  [1:0] stall_resp_q;
  reg        stall_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_q <= 1'b0;
    end else begin
      stall_q      <= s_rvalid && !rready;
      stall_id_q   <= s_rid;
      stall_data_q <= s_rdata[4:0];
      stall_resp_q <= s_rresp;
      stall_last_q <= s_rlast;
    end
  end

  // Cycles with nothing new to do and the R channel open
  reg  [6:0] quiet_q;
  wire       quiet = !ar_valid && (split_count_q == 3'd0) && (pend_q[0] == {SLOTS{1'b0}}) &&
                     (pend_q[1] == {SLOTS{1'b0}}) && rready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= 7'd0;
    end else begin
      quiet_q <= !quiet ? 7'd0 : (quiet_q == 7'h7f) ? quiet_q : quiet_q + 7'd1;
    end
  end

  // Quiet cycles with reads outstanding and no beat since the last one
  reg  [4:0] wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= 5'd0;
    end else begin
      wait_q <= (!quiet || (rec_live_q == {RECS{1'b0}}) || r_beat) ? 5'd0 :
                (wait_q == 5'h1f) ? wait_q : wait_q + 5'd1;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Exactly once: every burst answers an accepted read that has not finished
  a_known: assert property (@(posedge clk) !rst_n || !r_beat || exp_found);

  // No interleaving within a burst
  a_whole: assert property (@(posedge clk) !rst_n || !r_beat || !in_burst_q || (r_id == burst_id_q));

  // ID order, and each beat from its own chunk
  a_resp: assert property (@(posedge clk) !rst_n || !r_beat || (s_rresp == (exp_dec ? RESP_DECERR : RESP_OKAY)));
  a_data: assert property (@(posedge clk) !rst_n || !r_beat || exp_dec || (s_rdata[TAG_W-1:0] == exp_tag));
  a_last: assert property (@(posedge clk) !rst_n || !r_beat || (s_rlast == exp_last));

  // AXI: a stalled beat is held
  a_hold: assert property (@(posedge clk) !rst_n || !stall_q ||
                           (s_rvalid && (s_rid == stall_id_q) && (s_rdata[4:0] == stall_data_q) &&
                            (s_rresp == stall_resp_q) && (s_rlast == stall_last_q)));

  // Progress: with every chunk in and R open, a beat goes out within GAP cycles
  a_progress: assert property (@(posedge clk) !rst_n || (wait_q < GAP));

  // Nothing is lost: with all data in and R open, every read finishes in DRAIN cycles
  a_drain: assert property (@(posedge clk) !rst_n || (quiet_q < DRAIN) || (rec_live_q == {RECS{1'b0}}));

  // Reachability: reordering across IDs, a two-chunk burst, DECERR, a full table
  c_pass: cover property (@(posedge clk) rst_n && r_beat && s_rlast && (r_k != acc_count_q[r_id]) &&
                          (done_count_q[!r_id] != acc_count_q[!r_id]));
  c_two: cover property (@(posedge clk) rst_n && r_beat && s_rlast && beat_q[2]);
  c_decerr: cover property (@(posedge clk) rst_n && r_beat && (s_rresp == RESP_DECERR));
  c_full: cover property (@(posedge clk) rst_n && !txn_avail);

endmodule
