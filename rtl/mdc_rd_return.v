// ============================================================================
// mdc_rd_return.v : read reorder buffers and AXI R channel
// ============================================================================

module mdc_rd_return #(
    parameter NUM_CH  = 2,
    parameter CH_IW   = 1,
    parameter DATA_W  = 128,
    parameter TXNS    = 32,
    parameter TXN_W   = 5,
    parameter SLOTS   = 48,
    parameter SLOT_IW = 6
) (
    input wire clk,
    input wire rst_n,

    // Transaction acceptance
    output wire             txn_avail,
    output wire [TXN_W-1:0] txn_cand,
    input  wire             ins_valid,
    input  wire [      5:0] ins_id,
    input  wire [      4:0] ins_addr_lo,
    input  wire [      7:0] ins_len,
    input  wire [      2:0] ins_size,
    input  wire [      1:0] ins_burst,

    // Chunks from the splitter
    output wire [  NUM_CH-1:0] slot_avail,
    output wire [NUM_CH*7-1:0] slot_cand,
    input  wire                alloc_valid,
    input  wire [   TXN_W-1:0] alloc_txn,
    input  wire                alloc_first,
    input  wire                alloc_last,
    input  wire                alloc_illegal,
    input  wire                alloc_decerr,
    input  wire [   CH_IW-1:0] alloc_ch,

    // Read data from the channels
    input wire [    NUM_CH-1:0] rb_wr_valid,
    input wire [  NUM_CH*7-1:0] rb_wr_bslot,
    input wire [NUM_CH*256-1:0] rb_wr_data,
    input wire [    NUM_CH-1:0] rb_wr_err,

    // AXI read data
    output wire [       5:0] s_rid,
    output wire [DATA_W-1:0] s_rdata,
    output wire [       1:0] s_rresp,
    output wire              s_rlast,
    output wire              s_rvalid,
    input  wire              s_rready
);

  localparam BUS_BYTES = DATA_W / 8;
  localparam SIZE_MAX = $clog2(BUS_BYTES);
  localparam OUT_DEPTH = 4;
  localparam OUT_W = 6 + DATA_W + 2 + 1;
  localparam [1:0] RESP_SLVERR = 2'b10;

  integer               t;
  integer               c;

  // ========================================================================
  // Transaction table
  // ========================================================================
  reg     [   TXNS-1:0] tx_valid;
  reg     [   TXNS-1:0] tx_youngest;
  reg     [   TXNS-1:0] tx_dep_valid;
  reg     [   TXNS-1:0] tx_split_done;
  reg     [   TXNS-1:0] tx_first_arrived;
  reg     [   TXNS-1:0] tx_started;
  reg     [   TXNS-1:0] tx_illegal;
  reg     [   TXNS-1:0] tx_single;
  reg     [   TXNS-1:0] tx_fixed;
  reg     [  TXN_W-1:0] tx_dep              [0:TXNS-1];
  reg     [        5:0] tx_id               [0:TXNS-1];
  reg     [        4:0] tx_addr             [0:TXNS-1];
  reg     [        7:0] tx_len              [0:TXNS-1];
  reg     [        2:0] tx_size             [0:TXNS-1];
  reg     [        4:0] tx_wrap             [0:TXNS-1];
  reg     [  CH_IW-1:0] tx_head_ch          [0:TXNS-1];
  reg     [SLOT_IW-1:0] tx_head             [0:TXNS-1];

  wire                  retire;
  reg     [  TXN_W-1:0] act_txn;
  wire                  pick_load;
  reg     [  TXN_W-1:0] pick_idx;

  // Burst class of the new transaction
  wire                  ins_illegal;
  wire                  ins_single;
  wire                  ins_fixed;
  wire    [        4:0] ins_wrap_mask;
  // The return side walks beats inside a chunk, so the chunk wrap is unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [        3:0] ins_chunk_wrap_mask;
  /* verilator lint_on UNUSEDSIGNAL */

  mdc_port_burst #(
      .SIZE_MAX(SIZE_MAX)
  ) u_burst (
      .addr_lo        (ins_addr_lo),
      .len            (ins_len),
      .size           (ins_size),
      .burst          (ins_burst),
      .illegal        (ins_illegal),
      .single         (ins_single),
      .fixed          (ins_fixed),
      .wrap_mask      (ins_wrap_mask),
      .chunk_wrap_mask(ins_chunk_wrap_mask)
  );

  mdc_port_slots #(
      .NUM  (TXNS),
      .IDX_W(TXN_W)
  ) u_txn_slots (
      .clk       (clk),
      .rst_n     (rst_n),
      .alloc     (ins_valid),
      .free_valid(retire),
      .free_idx  (act_txn),
      .avail     (txn_avail),
      .cand_idx  (txn_cand)
  );

  // ------------------------------------------------------------------------
  // Same-ID predecessor
  // ------------------------------------------------------------------------
  reg  [ TXNS-1:0] id_match;
  reg  [TXN_W-1:0] dep_idx;
  wire             do_ins = ins_valid & txn_avail;

  always @(*) begin
    dep_idx = {TXN_W{1'b0}};
    for (t = 0; t < TXNS; t = t + 1) begin
      id_match[t] = tx_valid[t] & tx_youngest[t] & (tx_id[t] == ins_id);
      if (id_match[t]) begin
        dep_idx = t[TXN_W-1:0];
      end
    end
  end

  // A predecessor that retires in this cycle no longer blocks
  wire                    dep_new = (|id_match) & ~(retire & (act_txn == dep_idx));

  // ------------------------------------------------------------------------
  // Split progress
  // ------------------------------------------------------------------------
  // The first chunk of a transaction is found by comparing the slot of each
  // arriving burst with the head slot that the table already holds, so the
  // banks keep no owner per slot.
  reg  [  CH_IW-1:0] prev_ch;
  reg  [SLOT_IW-1:0] prev_slot;
  wire [SLOT_IW-1:0] alloc_slot;
  wire               bank_alloc = alloc_valid & ~alloc_illegal;
  reg  [   TXNS-1:0] tx_head_known;
  reg  [   TXNS-1:0] first_set;

  always @(*) begin
    for (t = 0; t < TXNS; t = t + 1) begin
      first_set[t] = alloc_valid & (alloc_txn == t[TXN_W-1:0]) & alloc_first
                         & (alloc_illegal | alloc_decerr);
      for (c = 0; c < NUM_CH; c = c + 1) begin
        if (rb_wr_valid[c] && tx_head_known[t] && (tx_head_ch[t] == c[CH_IW-1:0]) &&
            (tx_head[t] == rb_wr_bslot[c*7+:SLOT_IW])) begin
          first_set[t] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_ch   <= {CH_IW{1'b0}};
      prev_slot <= {SLOT_IW{1'b0}};
    end else if (bank_alloc) begin
      prev_ch   <= alloc_ch;
      prev_slot <= alloc_slot;
    end
  end

  // ------------------------------------------------------------------------
  // Table update
  // ------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_valid         <= {TXNS{1'b0}};
      tx_youngest      <= {TXNS{1'b0}};
      tx_dep_valid     <= {TXNS{1'b0}};
      tx_split_done    <= {TXNS{1'b0}};
      tx_first_arrived <= {TXNS{1'b0}};
      tx_started       <= {TXNS{1'b0}};
      tx_head_known    <= {TXNS{1'b0}};
      for (t = 0; t < TXNS; t = t + 1) begin
        tx_dep[t]     <= {TXN_W{1'b0}};
        tx_head_ch[t] <= {CH_IW{1'b0}};
        tx_head[t]    <= {SLOT_IW{1'b0}};
      end
    end else begin
      for (t = 0; t < TXNS; t = t + 1) begin
        if (retire && (tx_dep[t] == act_txn)) begin
          tx_dep_valid[t] <= 1'b0;
        end
        if (retire && (act_txn == t[TXN_W-1:0])) begin
          tx_valid[t] <= 1'b0;
        end
        if (do_ins && id_match[t]) begin
          tx_youngest[t] <= 1'b0;
        end
        if (first_set[t]) begin
          tx_first_arrived[t] <= 1'b1;
        end
        if (alloc_valid && (alloc_txn == t[TXN_W-1:0])) begin
          if (alloc_last || alloc_illegal) begin
            tx_split_done[t] <= 1'b1;
          end
          if (alloc_first && !alloc_illegal) begin
            tx_head_known[t] <= 1'b1;
            tx_head_ch[t]    <= alloc_ch;
            tx_head[t]       <= alloc_slot;
          end
        end
        if (do_ins && (txn_cand == t[TXN_W-1:0])) begin
          tx_valid[t]         <= 1'b1;
          tx_youngest[t]      <= 1'b1;
          tx_dep_valid[t]     <= dep_new;
          tx_dep[t]           <= dep_idx;
          tx_split_done[t]    <= 1'b0;
          tx_first_arrived[t] <= 1'b0;
          tx_started[t]       <= 1'b0;
          tx_head_known[t]    <= 1'b0;
        end
      end
      if (pick_load) begin
        tx_started[pick_idx] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (do_ins) begin
      tx_id[txn_cand]      <= ins_id;
      tx_addr[txn_cand]    <= ins_addr_lo;
      tx_len[txn_cand]     <= ins_len;
      tx_size[txn_cand]    <= ins_size;
      tx_wrap[txn_cand]    <= ins_wrap_mask;
      tx_illegal[txn_cand] <= ins_illegal;
      tx_single[txn_cand]  <= ins_single | ins_illegal;
      tx_fixed[txn_cand]   <= ins_fixed;
    end
  end

  // ========================================================================
  // Reorder-buffer banks
  // ========================================================================
  wire [        NUM_CH-1:0] look_arrived;
  wire [      NUM_CH*2-1:0] look_resp;
  wire [        NUM_CH-1:0] look_link_valid;
  wire [  NUM_CH*CH_IW-1:0] look_link_ch;
  wire [NUM_CH*SLOT_IW-1:0] look_link_slot;
  wire [    NUM_CH*256-1:0] bank_rd_data;
  wire [        NUM_CH-1:0] bank_rd_en;
  wire [        NUM_CH-1:0] bank_release;
  wire [NUM_CH*SLOT_IW-1:0] bank_cand;
  reg  [         CH_IW-1:0] loc_ch;
  reg  [       SLOT_IW-1:0] loc_slot;

  assign alloc_slot = bank_cand[alloc_ch*SLOT_IW+:SLOT_IW];

  genvar g;
  generate
    for (g = 0; g < NUM_CH; g = g + 1) begin : g_bank
      mdc_rd_return_bank #(
          .CH_IW  (CH_IW),
          .SLOTS  (SLOTS),
          .SLOT_IW(SLOT_IW)
      ) u_bank (
          .clk            (clk),
          .rst_n          (rst_n),
          .slot_avail     (slot_avail[g]),
          .slot_cand      (bank_cand[g*SLOT_IW+:SLOT_IW]),
          .alloc_valid    (bank_alloc & (alloc_ch == g)),
          .alloc_decerr   (alloc_decerr),
          .link_wr        (bank_alloc & ~alloc_first & (prev_ch == g)),
          .link_slot      (prev_slot),
          .link_to_ch     (alloc_ch),
          .link_to_slot   (alloc_slot),
          .rb_wr_valid    (rb_wr_valid[g]),
          .rb_wr_bslot    (rb_wr_bslot[g*7+:7]),
          .rb_wr_data     (rb_wr_data[g*256+:256]),
          .rb_wr_err      (rb_wr_err[g]),
          .look_slot      (loc_slot),
          .look_arrived   (look_arrived[g]),
          .look_resp      (look_resp[g*2+:2]),
          .look_link_valid(look_link_valid[g]),
          .look_link_ch   (look_link_ch[g*CH_IW+:CH_IW]),
          .look_link_slot (look_link_slot[g*SLOT_IW+:SLOT_IW]),
          .rd_en          (bank_rd_en[g]),
          .rd_data        (bank_rd_data[g*256+:256]),
          .release_valid  (bank_release[g]),
          .release_slot   (loc_slot)
      );

      if (SLOT_IW < 7) begin : g_pad
        assign slot_cand[g*7+:7] = {{(7 - SLOT_IW) {1'b0}}, bank_cand[g*SLOT_IW+:SLOT_IW]};
      end else begin : g_full
        assign slot_cand[g*7+:7] = bank_cand[g*SLOT_IW+:7];
      end
    end
  endgenerate

  // ========================================================================
  // Start selection
  // ========================================================================
  // A transaction is ready once its first chunk is in, every older one of
  // its ID has finished (or is the one now streaming, which ends first),
  // and it is fully split or is the oldest read still outstanding.
  reg  [ TXNS-1:0] ready_d;
  reg  [ TXNS-1:0] ready_q;
  reg  [ TXNS-1:0] older_done;
  reg              act_valid;
  reg              nxt_valid;
  reg  [TXN_W-1:0] nxt_txn;
  reg  [TXN_W-1:0] rr_ptr;
  wire             act_finish;

  always @(*) begin
    for (t = 0; t < TXNS; t = t + 1) begin
      older_done[t] = tx_valid[t] & tx_split_done[t] & ~(act_valid & (act_txn == t[TXN_W-1:0]));
    end
    for (t = 0; t < TXNS; t = t + 1) begin
      ready_d[t] = tx_valid[t] & ~tx_started[t] & tx_first_arrived[t]
                       & (~tx_dep_valid[t] | (act_valid & (tx_dep[t] == act_txn)))
                       & (tx_split_done[t] | ~(|older_done));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= {TXNS{1'b0}};
    end else begin
      ready_q <= ready_d;
    end
  end

  // Round-robin pick among ready transactions
  reg  [TXNS-1:0] pick_vec;
  reg             pick_any;
  wire            nxt_free = ~nxt_valid | ~act_valid | act_finish;

  always @(*) begin
    pick_vec = ready_q & ~tx_started;
    pick_any = |pick_vec;
    pick_idx = {TXN_W{1'b0}};
    for (t = TXNS - 1; t >= 0; t = t - 1) begin
      if (pick_vec[t]) begin
        pick_idx = t[TXN_W-1:0];
      end
    end
    for (t = TXNS - 1; t >= 0; t = t - 1) begin
      if (pick_vec[t] && (t[TXN_W-1:0] >= rr_ptr)) begin
        pick_idx = t[TXN_W-1:0];
      end
    end
  end

  assign pick_load = pick_any & nxt_free;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_ptr <= {TXN_W{1'b0}};
    end else if (pick_load) begin
      rr_ptr <= (pick_idx == TXNS[TXN_W-1:0] - 1'b1) ? {TXN_W{1'b0}} : pick_idx + 1'b1;
    end
  end

  // ========================================================================
  // Beat fetch
  // ========================================================================
  reg act_illegal;
  reg act_single;
  reg act_fixed;
  reg [5:0] act_id;
  reg [4:0] act_addr;
  reg [7:0] act_left;
  reg [2:0] act_size;
  reg [4:0] act_wrap;
  reg loc_wait;
  reg loc_fresh;

  reg s2_valid;
  reg [CH_IW-1:0] s2_ch;
  reg [4:0] s2_bus_ofs;
  reg [1:0] s2_resp;
  reg s2_last;
  reg [5:0] s2_id;
  wire [2:0] out_count;

  wire credit = ({1'b0, out_count} + {3'd0, s2_valid}) < OUT_DEPTH;
  wire cur_ready = act_illegal | look_arrived[loc_ch];
  wire emit = act_valid & ~loc_wait & credit & cur_ready;
  wire [4:0] size_mask = ~(5'h1f << act_size);
  wire [4:0] beat_al = act_addr & ~size_mask;
  wire [5:0] beat_sum = {1'b0, beat_al} + (6'd1 << act_size);
  wire beat_last = (act_left == 8'd0);
  wire chunk_end = beat_last | (~act_single & beat_sum[5]);
  wire [4:0] addr_next  = act_fixed ? act_addr : ((act_addr & ~act_wrap) | (beat_sum[4:0] & act_wrap));
  wire link_ok = look_link_valid[loc_ch];
  wire follow = act_valid & ~act_illegal & link_ok & (loc_wait | (emit & chunk_end & ~beat_last));
  wire drop_last = emit & beat_last & ~act_illegal;

  assign act_finish = emit & beat_last;
  assign retire     = act_finish;

  generate
    for (g = 0; g < NUM_CH; g = g + 1) begin : g_port
      assign bank_rd_en[g]   = emit & loc_fresh & ~act_illegal & (loc_ch == g);
      assign bank_release[g] = (follow | drop_last) & (loc_ch == g);
    end
  endgenerate

  wire act_load = nxt_valid & (~act_valid | act_finish);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_valid <= 1'b0;
      nxt_valid <= 1'b0;
      loc_wait  <= 1'b0;
      loc_fresh <= 1'b0;
    end else begin
      if (act_load) begin
        act_valid <= 1'b1;
      end else if (act_finish) begin
        act_valid <= 1'b0;
      end
      if (pick_load) begin
        nxt_valid <= 1'b1;
      end else if (act_load) begin
        nxt_valid <= 1'b0;
      end
      if (act_load) begin
        loc_wait  <= 1'b0;
        loc_fresh <= 1'b1;
      end else if (follow) begin
        loc_wait  <= 1'b0;
        loc_fresh <= 1'b1;
      end else if (emit) begin
        loc_fresh <= 1'b0;
        if (chunk_end && !beat_last) begin
          loc_wait <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nxt_txn     <= {TXN_W{1'b0}};
      act_txn     <= {TXN_W{1'b0}};
      act_illegal <= 1'b0;
      act_single  <= 1'b0;
      act_fixed   <= 1'b0;
      act_id      <= 6'd0;
      act_addr    <= 5'd0;
      act_left    <= 8'd0;
      act_size    <= 3'd0;
      act_wrap    <= 5'd0;
      loc_ch      <= {CH_IW{1'b0}};
      loc_slot    <= {SLOT_IW{1'b0}};
    end else begin
      if (pick_load) begin
        nxt_txn <= pick_idx;
      end
      if (act_load) begin
        act_txn     <= nxt_txn;
        act_illegal <= tx_illegal[nxt_txn];
        act_single  <= tx_single[nxt_txn];
        act_fixed   <= tx_fixed[nxt_txn];
        act_id      <= tx_id[nxt_txn];
        act_addr    <= tx_addr[nxt_txn];
        act_left    <= tx_len[nxt_txn];
        act_size    <= tx_size[nxt_txn];
        act_wrap    <= tx_wrap[nxt_txn];
        loc_ch      <= tx_head_ch[nxt_txn];
        loc_slot    <= tx_head[nxt_txn];
      end else begin
        if (emit) begin
          act_addr <= addr_next;
          act_left <= act_left - 8'd1;
        end
        if (follow) begin
          loc_ch   <= look_link_ch[loc_ch*CH_IW+:CH_IW];
          loc_slot <= look_link_slot[loc_ch*SLOT_IW+:SLOT_IW];
        end
      end
    end
  end

  // ------------------------------------------------------------------------
  // Stage 2: lane formatting
  // ------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= emit;
    end
  end

  always @(posedge clk) begin
    if (emit) begin
      s2_ch      <= loc_ch;
      s2_bus_ofs <= act_addr & ~(BUS_BYTES[4:0] - 5'd1);
      s2_resp    <= act_illegal ? RESP_SLVERR : look_resp[loc_ch*2+:2];
      s2_last    <= beat_last;
      s2_id      <= act_id;
    end
  end

  wire    [     255:0] s2_chunk = bank_rd_data[s2_ch*256+:256];
  reg     [DATA_W-1:0] s2_lanes;
  wire    [DATA_W-1:0] s2_data = (s2_resp == 2'b00) ? s2_lanes : {DATA_W{1'b0}};
  integer              b;

  always @(*) begin
    for (b = 0; b < BUS_BYTES; b = b + 1) begin
      s2_lanes[b*8+:8] = s2_chunk[(s2_bus_ofs+b[4:0])*8+:8];
    end
  end
  wire [OUT_W-1:0] out_head;

  // ------------------------------------------------------------------------
  // Output queue
  // ------------------------------------------------------------------------
  mdc_port_fifo #(
      .WIDTH (OUT_W),
      .DEPTH (OUT_DEPTH),
      .ADDR_W(2),
      .CNT_W (3)
  ) u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (s2_valid),
      .push_data ({s2_id, s2_data, s2_resp, s2_last}),
      .pop       (s_rready),
      .head_valid(s_rvalid),
      .head_data (out_head),
      .count     (out_count)
  );

  assign {s_rid, s_rdata, s_rresp, s_rlast} = out_head;

endmodule
