// ============================================================================
// port_env.sv : one port front end with master, responder and model
// ============================================================================

module port_env
  import port_pkg::*;
#(
    parameter int        PORT      = 1,
    parameter int        DATA_W    = 256,
    parameter int        CH_BIT    = 2,
    parameter int        ROW_BASE  = 10,
    parameter int        ROW_BITS  = 13,
    parameter int        BANK_SEL0 = 6,
    parameter int        BANK_SEL1 = 7,
    parameter int        BANK_SEL2 = 8,
    parameter int        BANK_SEL3 = 9,
    parameter bit [15:0] XOR0      = 16'h0003,
    parameter bit [15:0] XOR1      = 16'h0005,
    parameter bit [15:0] XOR2      = 16'h000a,
    parameter bit [15:0] XOR3      = 16'h0000,
    parameter int        TRAFFIC   = 600
) (
    input  logic clk,
    output logic done
);

  // ==========================================================================
  // Sizes and configuration
  // ==========================================================================
  localparam int NUM_CH = 2;
  localparam int NB = DATA_W / 8;
  localparam int SIZE_MAX = $clog2(NB);
  localparam bit [31:0] CAP = 32'(NUM_CH) << (ROW_BITS + 15);
  localparam int WINDOW = 65536;
  localparam int MAX_OUT = 24;
  localparam int STALL_LIMIT = 20000;

  localparam bit [31:0] AMAP0 = 32'(CH_BIT) | (32'(ROW_BASE) << 8) | (32'(ROW_BITS) << 16);
  localparam bit [31:0] AMAP1 = 32'(BANK_SEL0) | (32'(BANK_SEL1) << 8) | (32'(BANK_SEL2) << 16)
                              | (32'(BANK_SEL3) << 24);
  localparam bit [31:0] AMAP_XOR01 = {XOR1, XOR0};
  localparam bit [31:0] AMAP_XOR23 = {XOR3, XOR2};

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic                  rst_n;
  logic [           5:0] awid;
  logic [          31:0] awaddr;
  logic [           7:0] awlen;
  logic [           2:0] awsize;
  logic [           1:0] awburst;
  logic                  awvalid;
  logic                  awready;
  logic [    DATA_W-1:0] wdata;
  logic [        NB-1:0] wstrb;
  logic                  wlast;
  logic                  wvalid;
  logic                  wready;
  logic [           5:0] bid;
  logic [           1:0] bresp;
  logic                  bvalid;
  logic                  bready;
  logic [           5:0] arid;
  logic [          31:0] araddr;
  logic [           7:0] arlen;
  logic [           2:0] arsize;
  logic [           1:0] arburst;
  logic                  arvalid;
  logic                  arready;
  logic [           5:0] rid;
  logic [    DATA_W-1:0] rdata;
  logic [           1:0] rresp;
  logic                  rlast;
  logic                  rvalid;
  logic                  rready;
  logic [    NUM_CH-1:0] fe_rd_valid;
  logic [    NUM_CH-1:0] fe_rd_ready;
  logic [  NUM_CH*7-1:0] fe_rd_bslot;
  logic [  NUM_CH*4-1:0] fe_rd_bank;
  logic [ NUM_CH*16-1:0] fe_rd_row;
  logic [  NUM_CH*6-1:0] fe_rd_col;
  logic [    NUM_CH-1:0] fe_wr_valid;
  logic [    NUM_CH-1:0] fe_wr_ready;
  logic [  NUM_CH*7-1:0] fe_wr_bslot;
  logic [  NUM_CH*4-1:0] fe_wr_bank;
  logic [ NUM_CH*16-1:0] fe_wr_row;
  logic [  NUM_CH*6-1:0] fe_wr_col;
  logic [    NUM_CH-1:0] fe_wr_masked;
  logic [    NUM_CH-1:0] wb_rd_valid;
  logic [  NUM_CH*7-1:0] wb_rd_bslot;
  logic [NUM_CH*256-1:0] wb_rd_data;
  logic [ NUM_CH*32-1:0] wb_rd_strb;
  logic [    NUM_CH-1:0] rb_wr_valid;
  logic [  NUM_CH*7-1:0] rb_wr_bslot;
  logic [NUM_CH*256-1:0] rb_wr_data;
  logic [    NUM_CH-1:0] rb_wr_err;
  logic                  ev_decerr;
  logic                  ev_slverr;

  mdc_port_fe #(
      .PORT  (PORT),
      .NUM_CH(NUM_CH),
      .DATA_W(DATA_W)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_awid        (awid),
      .s_awaddr      (awaddr),
      .s_awlen       (awlen),
      .s_awsize      (awsize),
      .s_awburst     (awburst),
      .s_awvalid     (awvalid),
      .s_awready     (awready),
      .s_wdata       (wdata),
      .s_wstrb       (wstrb),
      .s_wlast       (wlast),
      .s_wvalid      (wvalid),
      .s_wready      (wready),
      .s_bid         (bid),
      .s_bresp       (bresp),
      .s_bvalid      (bvalid),
      .s_bready      (bready),
      .s_arid        (arid),
      .s_araddr      (araddr),
      .s_arlen       (arlen),
      .s_arsize      (arsize),
      .s_arburst     (arburst),
      .s_arvalid     (arvalid),
      .s_arready     (arready),
      .s_rid         (rid),
      .s_rdata       (rdata),
      .s_rresp       (rresp),
      .s_rlast       (rlast),
      .s_rvalid      (rvalid),
      .s_rready      (rready),
      .cfg_amap0     (AMAP0),
      .cfg_amap1     (AMAP1),
      .cfg_amap_xor01(AMAP_XOR01),
      .cfg_amap_xor23(AMAP_XOR23),
      .fe_rd_valid   (fe_rd_valid),
      .fe_rd_ready   (fe_rd_ready),
      .fe_rd_bslot   (fe_rd_bslot),
      .fe_rd_bank    (fe_rd_bank),
      .fe_rd_row     (fe_rd_row),
      .fe_rd_col     (fe_rd_col),
      .fe_wr_valid   (fe_wr_valid),
      .fe_wr_ready   (fe_wr_ready),
      .fe_wr_bslot   (fe_wr_bslot),
      .fe_wr_bank    (fe_wr_bank),
      .fe_wr_row     (fe_wr_row),
      .fe_wr_col     (fe_wr_col),
      .fe_wr_masked  (fe_wr_masked),
      .wb_rd_valid   (wb_rd_valid),
      .wb_rd_bslot   (wb_rd_bslot),
      .wb_rd_data    (wb_rd_data),
      .wb_rd_strb    (wb_rd_strb),
      .rb_wr_valid   (rb_wr_valid),
      .rb_wr_bslot   (rb_wr_bslot),
      .rb_wr_data    (rb_wr_data),
      .rb_wr_err     (rb_wr_err),
      .ev_decerr     (ev_decerr),
      .ev_slverr     (ev_slverr)
  );

  // ==========================================================================
  // Reference address map
  // ==========================================================================
  // Chunk key {channel, bank, row, column}, the responder's storage index.
  // Field positions are chunk address bits.
  function automatic bit [26:0] ref_key(bit [31:0] a);
    bit [26:0] chunk;
    bit [26:0] d;
    bit [15:0] row;
    bit [ 3:0] bank;
    bit [ 5:0] col;
    bit [26:0] taken;
    int        sel  [4];
    bit [15:0] xmask[4];
    int        n;
    sel   = '{BANK_SEL0, BANK_SEL1, BANK_SEL2, BANK_SEL3};
    xmask = '{XOR0, XOR1, XOR2, XOR3};
    chunk = a[31:5];
    d     = ((chunk >> (CH_BIT + 1)) << CH_BIT) | (chunk & ((27'd1 << CH_BIT) - 1));
    row   = 16'((d >> ROW_BASE) & ((27'd1 << ROW_BITS) - 1));
    taken = '0;
    for (int i = 0; i < ROW_BITS; i++) taken[ROW_BASE+i] = 1'b1;
    for (int i = 0; i < 4; i++) begin
      bank[i]       = d[sel[i]] ^ (^(row & xmask[i]));
      taken[sel[i]] = 1'b1;
    end
    n   = 0;
    col = '0;
    for (int j = 0; j < ROW_BITS + 10; j++) begin
      if (!taken[j] && n < 6) begin
        col[n] = d[j];
        n++;
      end
    end
    return {chunk[CH_BIT], bank, row, col};
  endfunction

  function automatic bit [255:0] pattern(bit [26:0] key);
    bit [255:0] p;
    for (int i = 0; i < 8; i++) p[i*32+:32] = {5'(i), key} * 32'h9e37_79b1 + 32'h5bd1_e995;
    return p;
  endfunction

  // Chunks whose column is 13 come back from the responder with an error
  function automatic bit poisoned(bit [26:0] key);
    return key[5:0] == 6'd13;
  endfunction

  // ==========================================================================
  // Memories and shared state
  // ==========================================================================
  PortState st = new();

  function automatic bit [7:0] model_byte(bit [31:0] a);
    bit [ 26:0] key = ref_key(a & ~32'h1f);
    bit [255:0] chunk = st.model_mem.exists(key) ? st.model_mem[key] : pattern(key);
    return chunk[(a[4:0])*8+:8];
  endfunction

  function automatic void model_write_byte(bit [31:0] a, bit [7:0] value);
    bit [26:0] key = ref_key(a & ~32'h1f);
    if (!st.model_mem.exists(key)) st.model_mem[key] = pattern(key);
    st.model_mem[key][(a[4:0])*8+:8] = value;
  endfunction

  // ==========================================================================
  // Master state
  // ==========================================================================
  bit release_now;
  int stall_cycles;

  function automatic bit is_illegal(AxiTxn t);
    if (t.size > SIZE_MAX) return 1;
    if (t.burst == BURST_WRAP) begin
      if (!(t.len inside {8'd1, 8'd3, 8'd7, 8'd15})) return 1;
      if ((t.addr & ((32'd1 << t.size) - 1)) != 0) return 1;
    end
    if (t.burst == BURST_FIXED && t.len > 15) return 1;
    return 0;
  endfunction

  // Expected responses and model update, in issue order
  function automatic void prepare(AxiTxn t);
    bit [31:0] a;
    bit [31:0] nbytes;
    bit [31:0] aligned;
    bit any_decerr;
    t.illegal = is_illegal(t);
    t.chunks.delete();
    t.exp_rdata.delete();
    t.exp_lanes.delete();
    t.exp_rresp.delete();
    any_decerr = 0;
    nbytes = 32'd1 << t.size;
    for (int n = 0; n <= t.len; n++) begin
      bit [MAX_BYTES*8-1:0] data;
      bit [  MAX_BYTES-1:0] lanes;
      bit [            1:0] resp;
      data  = '0;
      lanes = '0;
      if (t.illegal) begin
        resp = RESP_SLVERR;
      end else begin
        a       = beat_addr(t, n);
        aligned = a & ~(nbytes - 1);
        if (!((a >> 5) inside {t.chunks})) t.chunks.push_back(a >> 5);
        if ((a & ~32'h1f) >= CAP) begin
          resp       = RESP_DECERR;
          any_decerr = 1;
        end else if (poisoned(ref_key(a & ~32'h1f))) begin
          resp = RESP_SLVERR;
        end else begin
          resp = RESP_OKAY;
        end
        for (bit [31:0] x = a; x < aligned + nbytes; x++) begin
          int lane = int'(x % NB);
          lanes[lane] = 1'b1;
          if (t.write) begin
            if (t.wstrb[n][lane] && (a & ~32'h1f) < CAP) model_write_byte(x, t.wdata[n][lane*8+:8]);
          end else begin
            data[lane*8+:8] = model_byte(x);
          end
        end
      end
      t.exp_rdata.push_back(data);
      t.exp_lanes.push_back(lanes);
      t.exp_rresp.push_back(resp);
    end
    t.exp_bresp = t.illegal ? RESP_SLVERR : any_decerr ? RESP_DECERR : RESP_OKAY;
  endfunction

  function automatic bit conflicts(AxiTxn t);
    foreach (t.chunks[i]) begin
      if (t.write && st.rd_busy.exists(t.chunks[i])) return 1;
      if (!t.write && st.wr_busy.exists(t.chunks[i])) return 1;
    end
    return 0;
  endfunction

  function automatic void mark_busy(AxiTxn t, int delta);
    foreach (t.chunks[i]) begin
      if (t.write) begin
        st.wr_busy[t.chunks[i]] += delta;
        if (st.wr_busy[t.chunks[i]] == 0) st.wr_busy.delete(t.chunks[i]);
      end else begin
        st.rd_busy[t.chunks[i]] += delta;
        if (st.rd_busy[t.chunks[i]] == 0) st.rd_busy.delete(t.chunks[i]);
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Random transaction
  // --------------------------------------------------------------------------
  function automatic AxiTxn random_txn(bit write, bit [31:0] base, int span);
    AxiTxn t = new();
    int    kind = $urandom_range(99);
    bit [31:0] nbytes;
    t.write = write;
    t.id    = 6'($urandom_range(3));
    t.size  = ($urandom_range(1)) ? 3'(SIZE_MAX) : 3'($urandom_range(SIZE_MAX));
    nbytes  = 32'd1 << t.size;
    t.addr  = base + $urandom_range(span - 1);
    if (kind < 60) begin
      t.burst = BURST_INCR;
      t.len = ($urandom_range(9) == 0) ? 8'($urandom_range(PORT == 1 ? 255 : 63)) :
          8'($urandom_range(15));
      if ($urandom_range(1)) t.addr = t.addr & ~(nbytes - 1);
      // Keep to the 4 KB page
      if (((t.addr & ~(nbytes - 1)) & 32'hfff) + (t.len + 1) * nbytes > 4096)
        t.len = 8'(((4096 - ((t.addr & ~(nbytes - 1)) & 32'hfff)) / nbytes) - 1);
    end else if (kind < 85) begin
      t.burst = BURST_WRAP;
      t.len   = 8'((2 << $urandom_range(3)) - 1);
      t.addr  = t.addr & ~(nbytes - 1);
    end else begin
      t.burst = BURST_FIXED;
      t.len   = 8'($urandom_range(15));
    end
    // Illegal forms answered with SLVERR
    if ($urandom_range(49) == 0) begin
      case ($urandom_range(
          3
      ))
        0: begin
          t.burst = BURST_WRAP;
          t.len   = 8'd4;
        end
        1: begin
          t.burst = BURST_WRAP;
          t.size  = 3'd1;
          t.addr  = t.addr | 32'd1;
          t.len   = 8'd3;
        end
        2: begin
          t.burst = BURST_INCR;
          t.size  = 3'(SIZE_MAX + 1);
          t.len   = 8'd2;
        end
        default: begin
          t.burst = BURST_FIXED;
          t.len   = 8'(16 + $urandom_range(8));
        end
      endcase
    end
    fill_data(t);
    return t;
  endfunction

  function automatic void fill_data(AxiTxn t);
    t.wdata.delete();
    t.wstrb.delete();
    if (!t.write) return;
    for (int n = 0; n <= t.len; n++) begin
      bit [MAX_BYTES*8-1:0] d;
      bit [  MAX_BYTES-1:0] s;
      for (int i = 0; i < MAX_BYTES / 4; i++) d[i*32+:32] = $urandom;
      s = ($urandom_range(3) == 0) ? MAX_BYTES'($urandom) : '1;
      t.wdata.push_back(d);
      t.wstrb.push_back(s);
    end
  endfunction

  // Only lanes of the beat may carry strobes
  function automatic void trim_strobes(AxiTxn t);
    bit [31:0] nbytes = 32'd1 << t.size;
    if (t.illegal) return;
    for (int n = 0; n <= t.len; n++) begin
      bit [31:0] a = beat_addr(t, n);
      bit [MAX_BYTES-1:0] lanes = '0;
      for (bit [31:0] x = a; x < (a & ~(nbytes - 1)) + nbytes; x++) lanes[x%NB] = 1'b1;
      t.wstrb[n] &= lanes;
    end
  endfunction

  function automatic void count_kinds(AxiTxn t);
    if (t.size < SIZE_MAX) st.cnt_narrow++;
    if (t.burst == BURST_WRAP) st.cnt_wrap++;
    if (t.burst == BURST_FIXED) st.cnt_fixed++;
    if ((t.addr & ((32'd1 << t.size) - 1)) != 0) st.cnt_unaligned++;
  endfunction

  // Issue one transaction if it does not meet an outstanding one
  function automatic bit issue(AxiTxn t);
    if (t.write) trim_strobes(t);
    t.illegal = is_illegal(t);
    if (!t.illegal) begin
      t.chunks.delete();
      for (int n = 0; n <= t.len; n++) begin
        bit [31:0] c = beat_addr(t, n) >> 5;
        if (!(c inside {t.chunks})) t.chunks.push_back(c);
      end
      if (conflicts(t)) return 0;
    end
    prepare(t);
    mark_busy(t, 1);
    count_kinds(t);
    if (t.write) begin
      st.aw_q.push_back(t);
      st.wr_out++;
    end else begin
      st.ar_q.push_back(t);
      st.exp_r[t.id].push_back(t);
      st.rd_out++;
    end
    return 1;
  endfunction

  // ==========================================================================
  // AXI drivers
  // ==========================================================================
  AxiTxn aw_cur;
  AxiTxn ar_cur;
  AxiTxn w_cur;
  int    w_beat;
  AxiTxn r_cur;

  task automatic drive_aw(AxiTxn t);
    awid    <= t.id;
    awaddr  <= t.addr;
    awlen   <= t.len;
    awsize  <= t.size;
    awburst <= t.burst;
    awvalid <= 1'b1;
    st.w_q.push_back(t);
  endtask

  task automatic drive_ar(AxiTxn t);
    arid    <= t.id;
    araddr  <= t.addr;
    arlen   <= t.len;
    arsize  <= t.size;
    arburst <= t.burst;
    arvalid <= 1'b1;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      if (!release_now) begin
        awvalid <= 1'b0;
        aw_cur = null;
      end else if (st.aw_prime != null) begin
        aw_cur      = st.aw_prime;
        st.aw_prime = null;
        drive_aw(aw_cur);
      end
    end else begin
      if (awvalid && awready) begin
        st.exp_b.push_back(aw_cur);
        aw_cur = null;
        awvalid <= 1'b0;
      end
      if (aw_cur == null && st.aw_q.size() > 0 && $urandom_range(99) < 70) begin
        aw_cur = st.aw_q.pop_front();
        drive_aw(aw_cur);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      if (!release_now) begin
        arvalid <= 1'b0;
        ar_cur = null;
      end else if (st.ar_prime != null) begin
        ar_cur      = st.ar_prime;
        st.ar_prime = null;
        drive_ar(ar_cur);
      end
    end else begin
      if (arvalid && arready) begin
        ar_cur = null;
        arvalid <= 1'b0;
      end
      if (ar_cur == null && st.ar_q.size() > 0 && $urandom_range(99) < 70) begin
        ar_cur = st.ar_q.pop_front();
        drive_ar(ar_cur);
      end
    end
  end

  // Write data, with random gaps between beats
  always @(posedge clk) begin
    if (!rst_n) begin
      wvalid <= 1'b0;
      w_cur  = null;
      w_beat = 0;
    end else begin
      if (wvalid && wready) begin
        w_beat++;
        wvalid <= 1'b0;
        if (w_beat > w_cur.len) begin
          w_cur  = null;
          w_beat = 0;
        end
      end
      if (w_cur == null && st.w_q.size() > 0) begin
        w_cur  = st.w_q.pop_front();
        w_beat = 0;
      end
      if (w_cur != null && $urandom_range(99) < 80) begin
        wdata  <= w_cur.wdata[w_beat][DATA_W-1:0];
        wstrb  <= w_cur.wstrb[w_beat][NB-1:0];
        wlast  <= (w_beat == w_cur.len);
        wvalid <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Response checks
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      bready <= 1'b0;
      rready <= 1'b0;
      r_cur = null;
    end else begin
      bready <= ($urandom_range(99) < 75);
      rready <= ($urandom_range(99) < 75);
      stall_cycles++;

      if (bvalid && bready) begin
        AxiTxn t;
        stall_cycles = 0;
        if (st.exp_b.size() == 0) $fatal(1, "port %0d: B with no write outstanding", PORT);
        t = st.exp_b.pop_front();
        if (bid !== t.id || bresp !== t.exp_bresp)
          $fatal(
              1,
              "port %0d: B id %0d resp %0d, expected id %0d resp %0d (addr %h len %0d)",
              PORT,
              bid,
              bresp,
              t.id,
              t.exp_bresp,
              t.addr,
              t.len
          );
        case (bresp)
          RESP_OKAY:   st.cnt_b_okay++;
          RESP_DECERR: st.cnt_b_decerr++;
          default:     st.cnt_b_slverr++;
        endcase
        mark_busy(t, -1);
        st.wr_out--;
      end

      if (rvalid && rready) begin
        AxiTxn t;
        int    n;
        bit [DATA_W-1:0] lane_mask;
        stall_cycles = 0;
        if (st.exp_r[rid].size() == 0) $fatal(1, "port %0d: R beat for idle id %0d", PORT, rid);
        t = st.exp_r[rid][0];
        if (r_cur != null && r_cur != t)
          $fatal(1, "port %0d: R interleaved id %0d into id %0d", PORT, rid, r_cur.id);
        r_cur = t;
        n = t.got;
        if (rresp !== t.exp_rresp[n])
          $fatal(
              1,
              "port %0d: R id %0d addr %h beat %0d resp %0d, expected %0d",
              PORT,
              rid,
              t.addr,
              n,
              rresp,
              t.exp_rresp[n]
          );
        for (int i = 0; i < NB; i++) lane_mask[i*8+:8] = {8{t.exp_lanes[n][i]}};
        if (rresp == RESP_OKAY && ((rdata ^ t.exp_rdata[n][DATA_W-1:0]) & lane_mask) != 0)
          $fatal(
              1,
              "port %0d: R id %0d addr %h size %0d burst %0d beat %0d data %h, expected %h",
              PORT,
              rid,
              t.addr,
              t.size,
              t.burst,
              n,
              rdata & lane_mask,
              t.exp_rdata[n][DATA_W-1:0] & lane_mask
          );
        if (rlast !== (n == t.len))
          $fatal(1, "port %0d: R id %0d beat %0d last %0d", PORT, rid, n, rlast);
        case (rresp)
          RESP_OKAY:   st.cnt_okay_beats++;
          RESP_DECERR: st.cnt_decerr_beats++;
          default:     st.cnt_slverr_beats++;
        endcase
        t.got = n + 1;
        if (rlast) begin
          void'(st.exp_r[rid].pop_front());
          r_cur = null;
          mark_busy(t, -1);
          st.rd_out--;
        end
      end

      if (ev_decerr) st.cnt_ev_decerr++;
      if (ev_slverr) st.cnt_ev_slverr++;
      if (stall_cycles > STALL_LIMIT && (st.rd_out > 0 || st.wr_out > 0))
        $fatal(
            1,
            "port %0d: no response for %0d cycles, %0d reads and %0d writes open",
            PORT,
            STALL_LIMIT,
            st.rd_out,
            st.wr_out
        );
    end
  end

  // ==========================================================================
  // Responder, one per channel
  // ==========================================================================
  typedef struct {
    bit        write;
    bit [6:0]  slot;
    bit [26:0] key;
    bit        launched;
    bit        captured;
    longint    seq;
  } op_t;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_resp
    op_t          pend        [$];
    op_t          wpipe       [2];
    bit   [  1:0] wpipe_valid;
    logic         rd_ready_c;
    logic         wr_ready_c;
    logic         wb_valid_c;
    logic [  6:0] wb_slot_c;
    logic         rb_valid_c;
    logic [  6:0] rb_slot_c;
    logic [255:0] rb_data_c;
    logic         rb_err_c;

    assign fe_rd_ready[c]         = rd_ready_c;
    assign fe_wr_ready[c]         = wr_ready_c;
    assign wb_rd_valid[c]         = wb_valid_c;
    assign wb_rd_bslot[c*7+:7]    = wb_slot_c;
    assign rb_wr_valid[c]         = rb_valid_c;
    assign rb_wr_bslot[c*7+:7]    = rb_slot_c;
    assign rb_wr_data[c*256+:256] = rb_data_c;
    assign rb_wr_err[c]           = rb_err_c;

    function automatic bit older_conflict(int idx, bit any_kind);
      for (int i = 0; i < idx; i++) begin
        if (pend[i].key == pend[idx].key && (any_kind || pend[i].write)) return 1;
      end
      return 0;
    endfunction

    always @(posedge clk) begin
      int found;
      if (!rst_n) begin
        pend.delete();
        wpipe_valid = '0;
        rd_ready_c <= 1'b0;
        wr_ready_c <= 1'b0;
        wb_valid_c <= 1'b0;
        rb_valid_c <= 1'b0;
      end else begin
        // Write data two cycles after the buffer read
        if (wpipe_valid[1]) begin
          bit [255:0] chunk;
          bit [ 31:0] strb;
          chunk = st.resp_mem.exists(wpipe[1].key) ? st.resp_mem[wpipe[1].key] :
              pattern(wpipe[1].key);
          strb = wb_rd_strb[c*32+:32];
          for (int b = 0; b < 32; b++) if (strb[b]) chunk[b*8+:8] = wb_rd_data[c*256+b*8+:8];
          st.resp_mem[wpipe[1].key] = chunk;
          found = -1;
          for (int i = 0; i < pend.size(); i++)
          if (found < 0 && pend[i].seq == wpipe[1].seq) found = i;
          if (found >= 0) pend.delete(found);
        end
        wpipe[1]       = wpipe[0];
        wpipe_valid[1] = wpipe_valid[0];
        wpipe_valid[0] = 1'b0;
        if (wb_valid_c) begin
          found = -1;
          for (int i = 0; i < pend.size(); i++)
          if (found < 0 && pend[i].write && pend[i].launched && !pend[i].captured
                && pend[i].slot == wb_slot_c)
            found = i;
          if (found < 0) $fatal(1, "port %0d ch %0d: write launch lost", PORT, c);
          pend[found].captured = 1'b1;
          wpipe[0]             = pend[found];
          wpipe_valid[0]       = 1'b1;
        end

        // Chunk handshakes
        if (fe_rd_valid[c] && rd_ready_c) begin
          op_t o;
          o.write    = 1'b0;
          o.slot     = fe_rd_bslot[c*7+:7];
          o.key      = {1'(c), fe_rd_bank[c*4+:4], fe_rd_row[c*16+:16], fe_rd_col[c*6+:6]};
          o.launched = 1'b0;
          o.captured = 1'b0;
          o.seq      = st.op_seq++;
          foreach (pend[i])
          if (!pend[i].write && pend[i].slot == o.slot)
            $fatal(1, "port %0d ch %0d: read slot %0d given twice", PORT, c, o.slot);
          pend.push_back(o);
        end
        if (fe_wr_valid[c] && wr_ready_c) begin
          op_t o;
          o.write    = 1'b1;
          o.slot     = fe_wr_bslot[c*7+:7];
          o.key      = {1'(c), fe_wr_bank[c*4+:4], fe_wr_row[c*16+:16], fe_wr_col[c*6+:6]};
          o.launched = 1'b0;
          o.captured = 1'b0;
          o.seq      = st.op_seq++;
          foreach (pend[i])
          if (pend[i].write && !pend[i].launched && pend[i].slot == o.slot)
            $fatal(1, "port %0d ch %0d: write slot %0d given twice", PORT, c, o.slot);
          pend.push_back(o);
        end

        rd_ready_c <= ($urandom_range(99) < 70);
        wr_ready_c <= ($urandom_range(99) < 70);
        wb_valid_c <= 1'b0;
        rb_valid_c <= 1'b0;

        // Launch one write, in random order among those free to go
        if (pend.size() > 0 && $urandom_range(99) < 60) begin
          int pick;
          pick = int'($urandom % pend.size());
          if (pend[pick].write && !pend[pick].launched && !older_conflict(pick, 1)) begin
            pend[pick].launched = 1'b1;
            wb_valid_c <= 1'b1;
            wb_slot_c  <= pend[pick].slot;
          end
        end

        // Answer one read
        if (pend.size() > 0 && $urandom_range(99) < 60) begin
          int pick;
          pick = int'($urandom % pend.size());
          if (!pend[pick].write && !older_conflict(pick, 0)) begin
            rb_valid_c <= 1'b1;
            rb_slot_c <= pend[pick].slot;
            rb_data_c <= st.resp_mem.exists(
                pend[pick].key
            ) ? st.resp_mem[pend[pick].key] : pattern(
                pend[pick].key
            );
            rb_err_c <= poisoned(pend[pick].key);
            pend.delete(pick);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Sequences
  // ==========================================================================
  task automatic random_traffic(int count, bit [31:0] base, int span);
    int issued = 0;
    while (issued < count) begin
      @(posedge clk);
      if (st.wr_out < MAX_OUT && $urandom_range(99) < 40) begin
        if (issue(random_txn(1, base, span))) issued++;
      end
      if (st.rd_out < MAX_OUT && $urandom_range(99) < 60) begin
        if (issue(random_txn(0, base, span))) issued++;
      end
    end
  endtask

  // Bursts across the top of the mapped space, then wholly above it
  task automatic straddle_traffic(int count);
    int issued = 0;
    while (issued < count) begin
      AxiTxn t = new();
      @(posedge clk);
      if (st.wr_out >= MAX_OUT || st.rd_out >= MAX_OUT) continue;
      t.write = (issued % 2 == 0);
      t.id    = 6'($urandom_range(3));
      t.size  = 3'(SIZE_MAX);
      t.burst = BURST_INCR;
      t.len   = 8'($urandom_range(3, 11));
      t.addr  = CAP - 32'($urandom_range(1, 4) * 32) + 32'($urandom_range(NB - 1));
      if (issued % 5 == 4) t.addr = CAP + 32'($urandom_range(4096));
      if (issued % 7 == 6) begin
        t.burst = BURST_WRAP;
        t.len   = 8'd2;
      end
      fill_data(t);
      if (issue(t)) issued++;
    end
  endtask

  task automatic drain();
    int waited = 0;
    while (st.wr_out > 0 || st.rd_out > 0) begin
      @(posedge clk);
      waited++;
      if (waited > 200000) $fatal(1, "port %0d: drain timed out", PORT);
    end
  endtask

  task automatic clear_master();
    st.aw_q.delete();
    st.w_q.delete();
    st.ar_q.delete();
    st.exp_b.delete();
    foreach (st.exp_r[i]) st.exp_r[i].delete();
    st.wr_busy.delete();
    st.rd_busy.delete();
    st.wr_out = 0;
    st.rd_out = 0;
  endtask

  // Reset, then offer a write and a read in the first cycle after it
  task automatic reset_with_access(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    clear_master();
    st.model_mem = st.resp_mem;
    st.aw_prime = new();
    st.aw_prime.write = 1'b1;
    st.aw_prime.id    = 6'd5;
    st.aw_prime.addr  = 32'h0002_0040;
    st.aw_prime.len   = 8'd3;
    st.aw_prime.size  = 3'(SIZE_MAX);
    st.aw_prime.burst = BURST_INCR;
    fill_data(st.aw_prime);
    trim_strobes(st.aw_prime);
    void'(issue(st.aw_prime));
    void'(st.aw_q.pop_back());
    st.ar_prime = new();
    st.ar_prime.write = 1'b0;
    st.ar_prime.id    = 6'd6;
    st.ar_prime.addr  = 32'h0003_0000;
    st.ar_prime.len   = 8'd1;
    st.ar_prime.size  = 3'(SIZE_MAX);
    st.ar_prime.burst = BURST_INCR;
    void'(issue(st.ar_prime));
    void'(st.ar_q.pop_back());
    release_now = 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    release_now = 1'b0;
    if (awvalid && arvalid) st.cnt_first_cycle++;
  endtask

  initial begin
    done        = 1'b0;
    rst_n       = 1'b1;
    release_now = 1'b0;
    #1 rst_n = 1'b0;
    clear_master();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    random_traffic(TRAFFIC, 32'h0, WINDOW);
    drain();
    straddle_traffic(60);
    random_traffic(TRAFFIC / 4, 32'h0, WINDOW);
    drain();

    // Reset in mid-traffic, twice
    for (int k = 0; k < 2; k++) begin
      random_traffic(TRAFFIC / 4, 32'h0, WINDOW);
      reset_with_access(3 + k);
      random_traffic(TRAFFIC / 4, 32'h0, WINDOW);
      drain();
    end

    $display("port %0d: beats okay %0d decerr %0d slverr %0d, B okay %0d decerr %0d slverr %0d",
             PORT, st.cnt_okay_beats, st.cnt_decerr_beats, st.cnt_slverr_beats, st.cnt_b_okay,
             st.cnt_b_decerr, st.cnt_b_slverr);
    $display("port %0d: narrow %0d wrap %0d fixed %0d unaligned %0d events decerr %0d slverr %0d",
             PORT, st.cnt_narrow, st.cnt_wrap, st.cnt_fixed, st.cnt_unaligned, st.cnt_ev_decerr,
             st.cnt_ev_slverr);
    if (st.cnt_decerr_beats == 0 || st.cnt_slverr_beats == 0 || st.cnt_b_decerr == 0 || st.cnt_b_slverr == 0)
      $fatal(1, "port %0d: error responses not covered", PORT);
    if (st.cnt_narrow == 0 || st.cnt_wrap == 0 || st.cnt_fixed == 0 || st.cnt_unaligned == 0)
      $fatal(1, "port %0d: burst kinds not covered", PORT);
    if (st.cnt_ev_decerr == 0 || st.cnt_ev_slverr == 0)
      $fatal(1, "port %0d: error events not seen", PORT);
    if (st.cnt_first_cycle != 2)
      $fatal(1, "port %0d: access in the first cycle after reset not made", PORT);
    done = 1'b1;
  end

endmodule
