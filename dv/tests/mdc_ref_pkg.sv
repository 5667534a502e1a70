// ============================================================================
// mdc_ref_pkg.sv : AXI transactions, master agents and reference model
// ============================================================================

package mdc_ref_pkg;

  import mdc_dv_pkg::*;

  localparam int RESP_OKAY   = 0;
  localparam int RESP_SLVERR = 2;
  localparam int RESP_DECERR = 3;

  localparam int BURST_FIXED = 0;
  localparam int BURST_INCR  = 1;
  localparam int BURST_WRAP  = 2;

  // Port widths in bytes, port 0 first
  localparam int PORT_BYTES[MDC_NUM_PORTS] = '{16, 32, 16, 8};

  function automatic bit pct_hit(int pct);
    return (pct > 0) && (int'($urandom_range(99)) < pct);
  endfunction

  // ==========================================================================
  // Address map
  // ==========================================================================
  class mdc_addr_map;

    int        num_ch   = 2;
    int        ch_bit   = 2;
    int        row_base = 10;
    int        row_bits = 16;
    int        bank_bit [4];
    bit [15:0] xor_mask [4];

    function new();
      set_regs(32'h0010_0A02, 32'h0908_0706, 32'h0, 32'h0);
    endfunction

    function void set_regs(bit [31:0] amap0, bit [31:0] amap1, bit [31:0] xor01, bit [31:0] xor23);
      ch_bit      = int'(amap0[4:0]);
      row_base    = int'(amap0[12:8]);
      row_bits    = int'(amap0[20:16]);
      bank_bit[0] = int'(amap1[4:0]);
      bank_bit[1] = int'(amap1[12:8]);
      bank_bit[2] = int'(amap1[20:16]);
      bank_bit[3] = int'(amap1[28:24]);
      xor_mask[0] = xor01[15:0];
      xor_mask[1] = xor01[31:16];
      xor_mask[2] = xor23[15:0];
      xor_mask[3] = xor23[31:16];
    endfunction

    function longint unsigned capacity();
      return longint'(num_ch) << (row_bits + 15);
    endfunction

    function bit is_col_bit(int k);
      if (k >= row_base && k < row_base + row_bits) return 1'b0;
      foreach (bank_bit[i]) if (bank_bit[i] == k) return 1'b0;
      return 1'b1;
    endfunction

    // Returns 0 for a decode error
    function bit decode(longint unsigned byte_addr, output int ch, output bit [3:0] bank, output bit [15:0] row,
                        output bit [5:0] col);
      longint unsigned c = byte_addr >> 5;
      longint unsigned d;
      int              n = 0;
      ch   = 0;
      bank = '0;
      row  = '0;
      col  = '0;
      if (byte_addr >= capacity()) return 1'b0;
      if (num_ch == 2) begin
        ch = int'((c >> ch_bit) & 1);
        d  = ((c >> (ch_bit + 1)) << ch_bit) | (c & ((longint'(1) << ch_bit) - 1));
      end else d = c;
      row = 16'((d >> row_base) & ((longint'(1) << row_bits) - 1));
      for (int i = 0; i < 4; i++) bank[i] = d[bank_bit[i]] ^ (^(row & xor_mask[i]));
      for (int k = 0; k < row_bits + 10 && n < 6; k++)
        if (is_col_bit(k)) begin
          col[n] = d[k];
          n++;
        end
      return 1'b1;
    endfunction

    function bit [MDC_CADDR_W-1:0] dev_key(longint unsigned byte_addr, output int ch);
      bit [3:0]  bank;
      bit [15:0] row;
      bit [5:0]  col;
      void'(decode(byte_addr, ch, bank, row, col));
      return mdc_dev_model::key(bank, row, col);
    endfunction

    // Byte address of chunk (ch, bank, row, col)
    function longint unsigned encode(int ch, bit [3:0] bank, bit [15:0] row, bit [5:0] col);
      longint unsigned d = longint'(row) << row_base;
      longint unsigned c;
      int              n = 0;
      for (int i = 0; i < 4; i++) if (bank[i] ^ (^(row & xor_mask[i]))) d |= longint'(1) << bank_bit[i];
      for (int k = 0; k < row_bits + 10 && n < 6; k++)
        if (is_col_bit(k)) begin
          if (col[n]) d |= longint'(1) << k;
          n++;
        end
      if (num_ch == 2)
        c = ((d >> ch_bit) << (ch_bit + 1)) | (longint'(ch) << ch_bit) | (d & ((longint'(1) << ch_bit) - 1));
      else c = d;
      return c << 5;
    endfunction

  endclass

  // ==========================================================================
  // One AXI transaction
  // ==========================================================================
  class mdc_axi_txn;

    int          port;
    int          port_bytes;
    bit          write;
    bit [5:0]    id;
    bit [31:0]   addr;
    int          len;
    int          size;
    int          burst;
    string       tag;

    // Per beat
    bit [255:0]  data       [];
    bit [31:0]   strb       [];
    bit [31:0]   beat_addr  [];
    int          lane_lo    [];
    int          lane_hi    [];
    bit [1:0]    exp_resp   [];
    bit [255:0]  rdata      [];
    bit [1:0]    rresp      [];

    // Results and times in cycles
    bit          proto_err;
    bit          dec_err;
    bit [1:0]    exp_bresp;
    bit [1:0]    bresp;
    int          seq;
    int          beats_seen;
    int          w_beats;
    bit          presented;
    bit          accepted;
    bit          w_done;
    bit          done;
    bit          lost;
    longint      t_queue;
    longint      t_addr;
    longint      t_wlast;
    longint      t_first;
    longint      t_resp;
    longint      t_lost;

    function new(int port_index, bit is_write, bit [5:0] txn_id, bit [31:0] start, int beats_minus_one,
                 int beat_size, int burst_type);
      port            = port_index;
      port_bytes      = PORT_BYTES[port_index];
      write           = is_write;
      id              = txn_id;
      addr            = start;
      len             = beats_minus_one;
      size            = beat_size;
      burst           = burst_type;
      data            = new[len + 1];
      strb            = new[len + 1];
      beat_addr       = new[len + 1];
      lane_lo         = new[len + 1];
      lane_hi         = new[len + 1];
      exp_resp        = new[len + 1];
      rdata           = new[len + 1];
      rresp           = new[len + 1];
      plan_beats();
    endfunction

    // Protocol errors of the AXI behavior rules
    function bit protocol_error();
      int nbeats = len + 1;
      if (burst == 3) return 1'b1;
      if ((1 << size) > port_bytes) return 1'b1;
      if (burst == BURST_WRAP && !(nbeats == 2 || nbeats == 4 || nbeats == 8 || nbeats == 16)) return 1'b1;
      if (burst == BURST_WRAP && (addr % (1 << size)) != 0) return 1'b1;
      if (burst == BURST_FIXED && nbeats > 16) return 1'b1;
      return 1'b0;
    endfunction

    // Beat addresses and byte lanes as in AXI4
    function void plan_beats();
      longint unsigned nb = longint'(1) << size;
      longint unsigned aligned = (longint'(addr) / nb) * nb;
      longint unsigned total = nb * longint'(len) + nb;
      longint unsigned wrap_lo = (longint'(addr) / total) * total;
      longint unsigned a;
      proto_err = protocol_error();
      for (int n = 0; n <= len; n++) begin
        case (burst)
          BURST_FIXED: a = longint'(addr);
          BURST_WRAP: begin
            a = longint'(addr) + longint'(n) * nb;
            if (a >= wrap_lo + total) a -= total;
          end
          default: a = (n == 0) ? longint'(addr) : aligned + longint'(n) * nb;
        endcase
        beat_addr[n] = 32'(a);
        if (proto_err) begin
          lane_lo[n] = 0;
          lane_hi[n] = -1;
        end else begin
          lane_lo[n] = int'(a % longint'(port_bytes));
          lane_hi[n] = int'(((a / nb) * nb) % longint'(port_bytes)) + int'(nb) - 1;
        end
      end
    endfunction

    function bit in_lanes(int n, int lane);
      return lane >= lane_lo[n] && lane <= lane_hi[n];
    endfunction

    // Byte address carried by a lane of beat n
    function longint unsigned lane_addr(int n, int lane);
      return (longint'(beat_addr[n]) / longint'(port_bytes)) * longint'(port_bytes) + longint'(lane);
    endfunction

    function int bytes_in_beat(int n);
      return lane_hi[n] - lane_lo[n] + 1;
    endfunction

    function int total_bytes();
      int sum = 0;
      for (int n = 0; n <= len; n++) sum += bytes_in_beat(n);
      return sum;
    endfunction

    function string describe();
      string kind = write ? "write" : "read";
      return $sformatf("%s port %0d id %0d addr %08h len %0d size %0d burst %0d%s%s", kind, port, id, addr, len, size,
                       burst, (tag == "") ? "" : " ", tag);
    endfunction

  endclass

  // ==========================================================================
  // One chunk write as the ordering rules see it
  // ==========================================================================
  class mdc_chunk_write;
    mdc_axi_txn txn;
    int         index;
    bit [255:0] data;
    bit [31:0]  strb;
  endclass

  class mdc_chunk_history;
    mdc_chunk_write writes[$];
  endclass

  // ==========================================================================
  // Reference model
  // ==========================================================================
  class mdc_ref_model;

    mdc_addr_map      map;
    mdc_chunk_history history [longint unsigned];
    bit               allow_slverr;
    bit               fatal_on_error = 1'b1;
    int               errors;
    int               beats_checked;
    int               bytes_checked;
    int               slverr_beats;
    int               decerr_beats;
    int               reads_done;
    int               writes_done;
    int               free_bytes;

    function new();
      map = new();
    endfunction

    function void error(string msg);
      errors++;
      if (fatal_on_error) $fatal(1, "reference model: %s", msg);
      else $display("reference model: %s", msg);
    endfunction

    // Expected responses of a new transaction
    function void plan(mdc_axi_txn t);
      t.dec_err   = 1'b0;
      t.exp_bresp = 2'(RESP_OKAY);
      for (int n = 0; n <= t.len; n++) begin
        if (t.proto_err) t.exp_resp[n] = 2'(RESP_SLVERR);
        else if (longint'(t.beat_addr[n]) >= map.capacity()) begin
          t.exp_resp[n] = 2'(RESP_DECERR);
          t.dec_err     = 1'b1;
        end else t.exp_resp[n] = 2'(RESP_OKAY);
      end
      if (t.proto_err) t.exp_bresp = 2'(RESP_SLVERR);
      else if (t.dec_err) t.exp_bresp = 2'(RESP_DECERR);
    endfunction

    // ------------------------------------------------------------------------
    // Write accepted: its chunks become visible candidates
    // ------------------------------------------------------------------------
    function void write_accepted(mdc_axi_txn t);
      mdc_chunk_write   cw;
      longint unsigned  chunk;
      longint unsigned  prev = '1;
      int               index = 0;
      if (t.proto_err) return;
      for (int n = 0; n <= t.len; n++) begin
        chunk = longint'(t.beat_addr[n]) >> 5;
        if (cw == null || chunk != prev || t.burst == BURST_FIXED) begin
          if (cw != null) add_chunk(prev, cw);
          cw       = new();
          cw.txn   = t;
          cw.index = index++;
          cw.data  = '0;
          cw.strb  = '0;
          prev     = chunk;
        end
        for (int lane = 0; lane < t.port_bytes; lane++)
          if (t.in_lanes(n, lane) && t.strb[n][lane]) begin
            int ofs = int'(t.lane_addr(n, lane) % 32);
            cw.data[8*ofs+:8] = t.data[n][8*lane+:8];
            cw.strb[ofs]      = 1'b1;
          end
      end
      if (cw != null) add_chunk(prev, cw);
    endfunction

    function void add_chunk(longint unsigned chunk, mdc_chunk_write cw);
      if ((chunk << 5) >= map.capacity()) return;
      if (!history.exists(chunk)) history[chunk] = new();
      history[chunk].writes.push_back(cw);
    endfunction

    // ------------------------------------------------------------------------
    // Order between two chunk writes that the rules fix
    // ------------------------------------------------------------------------
    static function bit ordered_before(mdc_chunk_write a, mdc_chunk_write b);
      if (a.txn == b.txn) return a.index < b.index;
      if (a.txn.port == b.txn.port) return a.txn.seq < b.txn.seq;
      if (a.txn.done && b.txn.t_addr > a.txn.t_resp) return 1'b1;
      if (a.txn.lost && b.txn.t_addr > a.txn.t_lost) return 1'b1;
      return 1'b0;
    endfunction

    // A read accepted after the B handshake of a write must see it.
    static function bit must_see(mdc_chunk_write w, mdc_axi_txn r);
      return w.txn.done && !w.txn.lost && w.txn.t_resp < r.t_addr;
    endfunction

    // ------------------------------------------------------------------------
    // Byte check: the values a read may return for one byte address
    // ------------------------------------------------------------------------
    function bit byte_ok(mdc_axi_txn r, longint unsigned a, bit [7:0] value, output string allowed);
      longint unsigned  chunk = a >> 5;
      int               ofs = int'(a % 32);
      mdc_chunk_history h;
      bit               initial_ok = 1'b1;
      bit               ok = 1'b0;
      int               ch;
      bit [7:0]         fill = mdc_dev_model::fill_byte(map.dev_key(a, ch), ofs);
      allowed = "";
      if (history.exists(chunk)) begin
        h = history[chunk];
        foreach (h.writes[i])
          if (h.writes[i].strb[ofs] && must_see(h.writes[i], r)) initial_ok = 1'b0;
        foreach (h.writes[i]) begin
          mdc_chunk_write w = h.writes[i];
          bit covered = 1'b0;
          if (!w.strb[ofs]) continue;
          foreach (h.writes[j])
            if (j != i && h.writes[j].strb[ofs] && must_see(h.writes[j], r) && ordered_before(w, h.writes[j])) covered = 1'b1;
          if (covered) continue;
          allowed = {allowed, $sformatf(" %02h(%s)", w.data[8*ofs+:8], w.txn.tag)};
          if (w.data[8*ofs+:8] == value) ok = 1'b1;
        end
      end
      if (initial_ok) begin
        allowed = {allowed, $sformatf(" %02h(initial)", fill)};
        if (fill == value) ok = 1'b1;
      end
      return ok;
    endfunction

    // ------------------------------------------------------------------------
    // One R beat
    // ------------------------------------------------------------------------
    function void read_beat(mdc_axi_txn t, int n, bit [255:0] data, bit [1:0] resp);
      bit [1:0] expect_resp = t.exp_resp[n];
      beats_checked++;
      if (resp != expect_resp) begin
        if (!(allow_slverr && resp == 2'(RESP_SLVERR) && expect_resp == 2'(RESP_OKAY)))
          error($sformatf("%s beat %0d: RRESP %0d, expected %0d", t.describe(), n, resp, expect_resp));
      end
      if (resp != 2'(RESP_OKAY)) begin
        if (resp == 2'(RESP_SLVERR)) slverr_beats++;
        if (resp == 2'(RESP_DECERR)) decerr_beats++;
        for (int lane = 0; lane < t.port_bytes; lane++)
          if ((t.proto_err || t.in_lanes(n, lane)) && data[8*lane+:8] != 8'h00)
            error($sformatf("%s beat %0d: error beat carries data %02h in lane %0d", t.describe(), n,
                            data[8*lane+:8], lane));
        return;
      end
      for (int lane = 0; lane < t.port_bytes; lane++)
        if (t.in_lanes(n, lane)) begin
          longint unsigned a = t.lane_addr(n, lane);
          string           allowed;
          bytes_checked++;
          if (!byte_ok(t, a, data[8*lane+:8], allowed))
            error($sformatf("%s beat %0d: byte %08h read %02h, allowed:%s", t.describe(), n, a, data[8*lane+:8],
                            allowed));
        end
    endfunction

    // A reset loses the pending writes of the block, including writes whose
    // early B response was already sent, so every earlier write may or may
    // not have reached memory.
    function void reset(longint cyc);
      foreach (history[c])
        foreach (history[c].writes[i])
          if (!history[c].writes[i].txn.lost) begin
            history[c].writes[i].txn.lost   = 1'b1;
            history[c].writes[i].txn.t_lost = cyc;
          end
    endfunction

    function void write_response(mdc_axi_txn t, bit [1:0] resp);
      if (resp != t.exp_bresp) error($sformatf("%s: BRESP %0d, expected %0d", t.describe(), resp, t.exp_bresp));
    endfunction

  endclass

  // ==========================================================================
  // Master agent of one port, driven by mdc_axi_master
  // ==========================================================================
  class mdc_axi_agent;

    int           port;
    int           port_bytes;
    mdc_ref_model rm;

    // Knobs, in percent per cycle
    int           aw_gap_pct;
    int           w_gap_pct;
    int           ar_gap_pct;
    int           rready_pct = 100;
    int           bready_pct = 100;

    // Percent of transactions with AxLOCK set and random AxCACHE, AxPROT and
    // AxQOS, which the block ignores (section 7.1)
    int           sideband_pct;
    int           locked_sent;

    // Queued, in flight and finished transactions
    mdc_axi_txn   aw_q       [$];
    mdc_axi_txn   w_q        [$];
    mdc_axi_txn   ar_q       [$];
    mdc_axi_txn   wr_out     [$];
    mdc_axi_txn   rd_out     [$];
    mdc_axi_txn   rd_active;
    mdc_axi_txn   finished   [$];
    bit           keep_finished;

    // Set by mdc_axi_bfm while a popped transaction is on its channel
    bit           aw_busy;
    bit           w_busy;
    bit           ar_busy;

    int           wr_seq;
    int           rd_seq;
    int           errors;
    bit           fatal_on_error = 1'b1;

    // Statistics
    longint       rd_bytes;
    longint       wr_bytes;
    longint       w_bytes;
    longint       first_r;
    longint       last_r;
    int           reads_done;
    int           writes_done;
    int           next_tag;

    function new(int port_index, mdc_ref_model model);
      port            = port_index;
      port_bytes      = PORT_BYTES[port_index];
      rm              = model;
      first_r         = -1;
    endfunction

    function void error(string msg);
      errors++;
      if (fatal_on_error) $fatal(1, "axi%0d: %s", port, msg);
      else $display("axi%0d: %s", port, msg);
    endfunction

    // ------------------------------------------------------------------------
    // Transactions from a test
    // ------------------------------------------------------------------------
    function mdc_axi_txn make(bit write, bit [5:0] id, bit [31:0] addr, int len, int size, int burst);
      mdc_axi_txn t = new(port, write, id, addr, len, size, burst);
      t.tag = $sformatf("p%0d%s%0d", port, write ? "w" : "r", next_tag++);
      rm.plan(t);
      return t;
    endfunction

    // Random data, strobes set on the container lanes with probability
    // strb_pct
    function mdc_axi_txn write(bit [5:0] id, bit [31:0] addr, int len, int size = -1, int burst = BURST_INCR,
                               int strb_pct = 100);
      mdc_axi_txn t;
      if (size < 0) size = $clog2(port_bytes);
      t = make(1'b1, id, addr, len, size, burst);
      for (int n = 0; n <= len; n++) begin
        for (int w = 0; w < 8; w++) t.data[n][32*w+:32] = $urandom;
        t.strb[n] = '0;
        for (int lane = 0; lane < port_bytes; lane++)
          if (t.in_lanes(n, lane) && (strb_pct >= 100 || pct_hit(strb_pct))) t.strb[n][lane] = 1'b1;
      end
      push_write(t);
      return t;
    endfunction

    function void push_write(mdc_axi_txn t);
      t.t_queue = -1;
      aw_q.push_back(t);
      w_q.push_back(t);
    endfunction

    function mdc_axi_txn read(bit [5:0] id, bit [31:0] addr, int len, int size = -1, int burst = BURST_INCR);
      mdc_axi_txn t;
      if (size < 0) size = $clog2(port_bytes);
      t = make(1'b0, id, addr, len, size, burst);
      ar_q.push_back(t);
      return t;
    endfunction

    function bit idle();
      return aw_q.size() == 0 && w_q.size() == 0 && ar_q.size() == 0 && wr_out.size() == 0 && rd_out.size() == 0 &&
             !aw_busy && !w_busy && !ar_busy;
    endfunction

    function int outstanding();
      return aw_q.size() + ar_q.size() + wr_out.size() + rd_out.size();
    endfunction

    // ------------------------------------------------------------------------
    // Handshakes, called by mdc_axi_master with the cycle number
    // ------------------------------------------------------------------------
    function void aw_accept(mdc_axi_txn t, longint cyc);
      t.t_addr   = cyc;
      t.seq      = wr_seq++;
      t.accepted = 1'b1;
      wr_out.push_back(t);
      rm.write_accepted(t);
    endfunction

    function void w_last(mdc_axi_txn t, longint cyc);
      t.t_wlast = cyc;
      t.w_done  = 1'b1;
    endfunction

    function void b_resp(bit [5:0] id, bit [1:0] resp, longint cyc);
      mdc_axi_txn t;
      if (wr_out.size() == 0) begin
        error($sformatf("B id %0d with no write outstanding", id));
        return;
      end
      t = wr_out[0];
      if (t.id != id) error($sformatf("B id %0d, oldest write is %s", id, t.describe()));
      if (!t.w_done) error($sformatf("B before the last W beat of %s", t.describe()));
      void'(wr_out.pop_front());
      t.bresp  = resp;
      t.t_resp = cyc;
      t.done   = 1'b1;
      rm.write_response(t, resp);
      rm.writes_done++;
      writes_done++;
      wr_bytes += longint'(t.total_bytes());
      if (keep_finished) finished.push_back(t);
    endfunction

    function void ar_accept(mdc_axi_txn t, longint cyc);
      t.t_addr   = cyc;
      t.seq      = rd_seq++;
      t.accepted = 1'b1;
      rd_out.push_back(t);
    endfunction

    function void r_beat(bit [5:0] id, bit [255:0] data, bit [1:0] resp, bit last, longint cyc);
      mdc_axi_txn t = rd_active;
      int         pick = -1;
      int         n;
      if (t != null && t.id != id) begin
        error($sformatf("R id %0d interleaved into %s at beat %0d", id, t.describe(), t.beats_seen));
        return;
      end
      if (t == null) begin
        foreach (rd_out[i])
          if (pick < 0 && rd_out[i].id == id) pick = i;
        if (pick < 0) begin
          error($sformatf("R id %0d with no read outstanding", id));
          return;
        end
        t = rd_out[pick];
        t.t_first = cyc;
      end
      n = t.beats_seen;
      if (last != (n == t.len)) error($sformatf("%s: RLAST %0d on beat %0d", t.describe(), last, n));
      t.rdata[n] = data;
      t.rresp[n] = resp;
      rm.read_beat(t, n, data, resp);
      rd_bytes += longint'(t.bytes_in_beat(n));
      if (first_r < 0) first_r = cyc;
      last_r = cyc;
      t.beats_seen++;
      if (n == t.len) begin
        t.done    = 1'b1;
        t.t_resp  = cyc;
        rd_active = null;
        foreach (rd_out[i])
          if (rd_out[i] == t) begin
            rd_out.delete(i);
            break;
          end
        rm.reads_done++;
        reads_done++;
        if (keep_finished) finished.push_back(t);
      end else rd_active = t;
    endfunction

    // The block loses every outstanding transaction in a reset. A write
    // that was accepted may or may not have reached memory.
    function void reset(longint cyc);
      foreach (wr_out[i]) begin
        wr_out[i].lost   = 1'b1;
        wr_out[i].t_lost = cyc;
      end
      rm.reset(cyc);
      wr_out.delete();
      rd_out.delete();
      aw_q.delete();
      w_q.delete();
      ar_q.delete();
      rd_active = null;
    endfunction

    // Drop every transaction whose address has not been presented yet
    function void cut();
      mdc_axi_txn keep[$];
      aw_q.delete();
      ar_q.delete();
      foreach (w_q[i]) if (w_q[i].presented) keep.push_back(w_q[i]);
      w_q = keep;
    endfunction

    function void clear_stats();
      rd_bytes = 0;
      wr_bytes = 0;
      w_bytes  = 0;
      first_r  = -1;
      last_r   = 0;
    endfunction

  endclass

  // ==========================================================================
  // Shared environment
  // ==========================================================================
  mdc_ref_model ref_model;
  mdc_axi_agent agent     [MDC_NUM_PORTS];

  function automatic mdc_ref_model get_ref();
    if (ref_model == null) ref_model = new();
    return ref_model;
  endfunction

  function automatic mdc_axi_agent get_agent(int p);
    if (agent[p] == null) agent[p] = new(p, get_ref());
    return agent[p];
  endfunction

endpackage
