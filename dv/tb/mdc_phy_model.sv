// ============================================================================
// mdc_phy_model.sv : command-level PHY model for one channel
// ============================================================================

module mdc_phy_model
  import mdc_dv_pkg::*;
#(
    parameter int CH = 0
) (
    input  logic         clk,
    input  logic         model_rst_n,
    input  logic         rst_n,
    input  logic         phy_cmd_valid,
    input  logic [  4:0] phy_cmd_op,
    input  logic [  3:0] phy_cmd_bank,
    input  logic [ 15:0] phy_cmd_row,
    input  logic [  5:0] phy_cmd_col,
    input  logic         phy_cmd_ap,
    input  logic [  7:0] phy_cmd_mra,
    input  logic [  7:0] phy_cmd_mrop,
    input  logic         phy_wr_valid,
    input  logic [127:0] phy_wr_data,
    input  logic [ 15:0] phy_wr_mask,
    output logic         phy_rd_valid,
    output logic [127:0] phy_rd_data,
    input  logic         phy_freq_req,
    input  logic [  1:0] phy_freq_fsp,
    output logic         phy_freq_ack,
    output logic         phy_upd_req,
    input  logic         phy_upd_ack,
    output logic         phy_train_req,
    input  logic         phy_train_start,
    output logic         phy_train_done,
    input  logic         phy_init_req,
    output logic         phy_init_ack,
    input  logic         clkm_req,
    input  logic         clkm_ack
);

  // --------------------------------------------------------------------------
  // Device and knobs
  // --------------------------------------------------------------------------
  mdc_dev_model dev = new($sformatf("ch%0d", CH));

  typedef enum int {
    FAULT_NONE,
    FAULT_DROP,
    FAULT_LATE1,
    FAULT_LATE2,
    FAULT_NO_BEAT1
  } fault_e;

  // Read return offset within the window: random per burst, or fixed at
  // rd_k_fixed (at most RWIN) for every burst
  bit          rd_k_random = 1'b1;
  int unsigned rd_k_fixed = 0;
  int unsigned freq_ack_delay = 6;
  int unsigned release_delay = 0;
  // Replaces release_delay for the next frequency acknowledge only
  int unsigned freq_release_late = 0;
  int unsigned upd_hold_cycles = 20;
  int unsigned train_cycles = 40;
  bit          check_mask_on_wr = 1'b1;
  bit          check_mr_at_switch;
  bit          init_expected;
  fault_e      fault_next = FAULT_NONE;
  bit          spurious_next;

  // Update and retraining requests at random times
  bit          random_maint_en;
  int unsigned random_gap_min = 400;
  int unsigned random_gap_max = 4000;
  int unsigned random_hold_max = 80;
  int          random_countdown;
  int          random_updates;
  int          random_trainings;

  // Results
  int          errors;
  string       last_error;
  int          fired                   [string];
  int          faults_done;
  int          reads_returned;
  int          writes_taken;
  int          freq_changes;
  int          updates;
  int          trainings;
  int          recoveries;
  int          aborted_changes;
  int          interrupted_updates;
  int          interrupted_trainings;
  longint      cycle;
  longint      period;
  bit          fatal_on_error = 1'b1;

  // --------------------------------------------------------------------------
  // Bursts in flight
  // --------------------------------------------------------------------------
  typedef struct {
    bit                   mrr;
    bit [7:0]             mr_value;
    bit [MDC_CADDR_W-1:0] key;
    longint               seq;
    longint               issue;
    longint               beat0;
    bit                   no_beat1;
    bit                   snap_valid;
    bit [255:0]           snap;
  } read_burst_t;

  typedef struct {
    bit [MDC_CADDR_W-1:0] key;
    bit                   masked;
    longint               seq;
    longint               beat0;
    bit [127:0]           data0;
    bit [15:0]            mask0;
  } write_burst_t;

  read_burst_t          rq                 [$];
  write_burst_t         wq                 [$];
  longint               seq;
  longint               last_beat0;
  bit                   beat1_due;
  bit           [127:0] beat1_data;
  int                   spurious_left;

  // Handshake state
  longint               last_edge;
  bit                   freq_req_q;
  int                   fsp_at_last_switch;
  bit                   clkm_ack_q;
  bit           [  1:0] freq_fsp_q;
  int                   freq_count;
  bit                   freq_busy;
  bit           [  1:0] freq_target;
  int                   freq_release;
  int                   train_release;
  int                   init_release;
  bit                   init_req_q;
  int                   init_step;
  bit                   upd_ack_q;
  bit                   upd_pending;
  int                   upd_count;
  bit                   train_start_q;
  bit                   train_pending;
  int                   train_count;
  bit                   train_running;

  // --------------------------------------------------------------------------
  // Error reporting
  // --------------------------------------------------------------------------
  function automatic void error(string rule, string msg);
    if (!fired.exists(rule)) fired[rule] = 0;
    fired[rule]++;
    errors++;
    last_error = {rule, ": ", msg};
    if (fatal_on_error) $fatal(1, "phy%0d cycle %0d: %s: %s", CH, cycle, rule, msg);
  endfunction

  function automatic int count(string rule);
    return fired.exists(rule) ? fired[rule] : 0;
  endfunction

  function automatic void clear_counts();
    fired.delete();
    errors = 0;
  endfunction

  function automatic bit data_in_flight();
    return rq.size() != 0 || wq.size() != 0 || beat1_due;
  endfunction

  function automatic mdc_timing_set active_set();
    return dev.tset[dev.active_sp];
  endfunction

  // --------------------------------------------------------------------------
  // Requests from the test
  // --------------------------------------------------------------------------
  function automatic void inject_fault(fault_e f);
    fault_next = f;
  endfunction

  function automatic void inject_spurious();
    spurious_next = 1'b1;
  endfunction

  function automatic void request_update(int unsigned hold);
    upd_hold_cycles = hold;
    upd_pending     = 1'b1;
  endfunction

  // Ends a window held open by a long request at its next cycle
  function automatic void end_update();
    upd_count = 0;
  endfunction

  function automatic void request_training(int unsigned length);
    train_cycles  = length;
    train_pending = 1'b1;
  endfunction

  // A request is placed only while the previous one of its kind has ended.
  function automatic void random_requests();
    if (!random_maint_en) return;
    if (random_countdown > 0) begin
      random_countdown--;
      return;
    end
    random_countdown = int'($urandom_range(random_gap_max, random_gap_min));
    if ($urandom_range(1) == 0) begin
      if (!upd_pending && !phy_upd_req && !phy_upd_ack) begin
        request_update($urandom_range(random_hold_max, 1));
        random_updates++;
      end
    end else if (!train_pending && !phy_train_req && !phy_train_start && !phy_train_done) begin
      request_training($urandom_range(random_hold_max, 1));
      random_trainings++;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Write data into the device
  // --------------------------------------------------------------------------
  // A read issued before this write but not yet returned keeps the old data.
  function automatic void apply_write(write_burst_t w, bit [127:0] data1, bit [15:0] mask1);
    bit [MDC_CADDR_W-1:0] k = w.key;
    foreach (rq[i])
    if (!rq[i].mrr && rq[i].key == k && rq[i].seq < w.seq && !rq[i].snap_valid) begin
      rq[i].snap_valid = 1'b1;
      rq[i].snap       = dev.read_chunk(k);
    end
    dev.write_chunk(k, {data1, w.data0}, {mask1, w.mask0});
    writes_taken++;
  endfunction

  function automatic bit [255:0] read_data(read_burst_t r);
    if (r.mrr) return {248'd0, r.mr_value};
    if (r.snap_valid) return r.snap;
    foreach (wq[i])
    if (wq[i].key == r.key && wq[i].seq < r.seq)
      error("read before write data", $sformatf(
            "read of cycle %0d returns before the write data of an earlier write", r.issue));
    return dev.read_chunk(r.key);
  endfunction

  // --------------------------------------------------------------------------
  // Command slot
  // --------------------------------------------------------------------------
  function automatic void take_command();
    mdc_timing_set                   s = active_set();
    bit            [            4:0] op = phy_cmd_op;
    bit            [            3:0] bank = phy_cmd_bank;
    bit            [            7:0] mr_value;
    bit            [MDC_CADDR_W-1:0] k;
    bit            [           15:0] row;

    if (phy_freq_req || phy_freq_ack) error("command in frequency change", mdc_dev_model::op_name(op));
    if (phy_upd_ack) error("command in PHY update", mdc_dev_model::op_name(op));
    if (phy_train_start) error("command in retraining", mdc_dev_model::op_name(op));
    if (phy_init_req || phy_init_ack) error("command in recovery", mdc_dev_model::op_name(op));
    if (clkm_req || clkm_ack) error("command in clock change", mdc_dev_model::op_name(op));

    row = dev.bank_row[bank];
    mr_value = dev.command(op, bank, phy_cmd_row, phy_cmd_col, phy_cmd_ap, phy_cmd_mra, phy_cmd_mrop, last_edge, period,
                           cycle);
    k = mdc_dev_model::key(bank, row, phy_cmd_col);
    seq++;

    if (op == MDC_OP_RD || op == MDC_OP_MRR) begin
      read_burst_t r;
      longint      earliest = cycle + longint'(s.rdly);
      longint      k_min = 0;
      longint      k_pick;
      longint      k_fixed = (rd_k_fixed > s.rwin) ? longint'(s.rwin) : longint'(rd_k_fixed);
      r.mrr        = (op == MDC_OP_MRR);
      r.mr_value   = mr_value;
      r.key        = k;
      r.seq        = seq;
      r.issue      = cycle;
      r.snap_valid = 1'b0;
      r.no_beat1   = (fault_next == FAULT_NO_BEAT1);
      if (last_beat0 + 2 > earliest) k_min = last_beat0 + 2 - earliest;
      if (rd_k_random)
        k_pick = k_min + longint'($urandom_range(0, (longint'(s.rwin) > k_min) ? int'(longint'(s.rwin) - k_min) : 0));
      else begin
        k_pick = k_fixed;
        if (k_pick < k_min) k_pick = k_min;
      end
      case (fault_next)
        FAULT_LATE1: k_pick = longint'(s.rwin) + 1;
        FAULT_LATE2: k_pick = longint'(s.rwin) + 2;
        default: ;
      endcase
      if (k_pick < k_min) k_pick = k_min;

      // Bursts that share a cycle of phy_rd_data. A PHY that returns every
      // burst at one offset cannot move a burst past the one before, and no
      // PHY can move it out of its window.
      if (fault_next == FAULT_NONE && faults_done == 0) begin
        if (k_min > longint'(s.rwin))
          error("read bursts meet", $sformatf(
                "%s of cycle %0d cannot start inside its window, the burst before holds phy_rd_data to cycle %0d",
                mdc_dev_model::op_name(op), cycle, last_beat0 + 1));
        else if (!rd_k_random && k_min > k_fixed)
          error("read bursts meet", $sformatf(
                "%s of cycle %0d at offset %0d shares a cycle with the burst before, which holds phy_rd_data to cycle %0d",
                mdc_dev_model::op_name(op), cycle, k_fixed, last_beat0 + 1));
      end
      r.beat0 = earliest + k_pick;
      if (fault_next == FAULT_DROP) begin
        $display("phy%0d cycle %0d: dropping the burst of the read of this cycle", CH, cycle);
      end else begin
        if (fault_next != FAULT_NONE)
          $display(
              "phy%0d cycle %0d: burst of this read starts at cycle %0d, window ends at %0d",
              CH,
              cycle,
              r.beat0,
              earliest + longint'(s.rwin)
          );
        rq.push_back(r);
        last_beat0 = r.beat0;
        // A result in an out-of-step window is discarded by the block.
        if (r.mrr && phy_cmd_mra == 8'd4 && fault_next == FAULT_NONE)
          dev.mr4_result(mr_value, last_edge + (r.beat0 - cycle) * period);
      end
      if (fault_next != FAULT_NONE) faults_done++;
      fault_next = FAULT_NONE;
    end

    if (op == MDC_OP_WR || op == MDC_OP_MWR) begin
      write_burst_t w;
      w.key    = k;
      w.masked = (op == MDC_OP_MWR);
      w.seq    = seq;
      w.beat0  = cycle + longint'(s.wdly);
      if (wq.size() > 0 && wq[$].beat0 + 2 > w.beat0)
        error("write burst overlap", $sformatf("write of cycle %0d overlaps the one before", cycle));
      wq.push_back(w);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Write data, checked in the cycle it is on the port
  // --------------------------------------------------------------------------
  function automatic void take_write_data();
    bit expect0 = wq.size() > 0 && wq[0].beat0 == cycle;
    bit expect1 = wq.size() > 0 && wq[0].beat0 + 1 == cycle;

    if (wq.size() > 0 && wq[0].beat0 + 1 < cycle) begin
      error("write data missing", $sformatf("burst due at cycle %0d never completed", wq[0].beat0));
      void'(wq.pop_front());
    end
    if ((expect0 || expect1) && !phy_wr_valid)
      error("write data missing", $sformatf("beat %0d not valid", expect1 ? 1 : 0));
    if (!(expect0 || expect1) && phy_wr_valid) error("write data not expected", "phy_wr_valid with no write due");
    if (!(expect0 || expect1)) return;

    if (!wq[0].masked && check_mask_on_wr && phy_wr_mask != '0)
      error("mask on WR", $sformatf("mask %04h on a WR burst", phy_wr_mask));
    if (expect0) begin
      wq[0].data0 = phy_wr_data;
      wq[0].mask0 = phy_wr_valid ? phy_wr_mask : '1;
    end else begin
      write_burst_t w = wq.pop_front();
      apply_write(w, phy_wr_data, phy_wr_valid ? phy_wr_mask : '1);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Read data for the next cycle
  // --------------------------------------------------------------------------
  function automatic void drive_read_data();
    phy_rd_valid <= 1'b0;
    phy_rd_data  <= '0;
    if (beat1_due) begin
      phy_rd_valid <= 1'b1;
      phy_rd_data  <= beat1_data;
      beat1_due = 1'b0;
      return;
    end
    if (rq.size() > 0 && rq[0].beat0 == cycle + 1) begin
      read_burst_t r = rq.pop_front();
      bit [255:0] d = read_data(r);
      phy_rd_valid <= 1'b1;
      phy_rd_data  <= d[127:0];
      beat1_data = d[255:128];
      beat1_due  = !r.no_beat1;
      if (r.no_beat1) $display("phy%0d cycle %0d: beat 1 of this burst is left out", CH, cycle + 1);
      reads_returned++;
      return;
    end
    if (spurious_left > 0 || (spurious_next && rq.size() == 0)) begin
      if (spurious_next) begin
        $display("phy%0d cycle %0d: driving read data with no read outstanding", CH, cycle + 1);
        spurious_next = 1'b0;
        spurious_left = 2;
        faults_done++;
      end
      phy_rd_valid <= 1'b1;
      phy_rd_data  <= {$urandom, $urandom, $urandom, $urandom};
      spurious_left--;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Handshakes
  // --------------------------------------------------------------------------
  // A change that has started completes even when a reset of the block
  // drops the request, because the PHY is not reset with the block.
  function automatic void freq_handshake();
    if (phy_freq_req && !freq_req_q) begin
      if (phy_freq_ack || freq_busy) error("frequency change", "request while the previous one is not over");
      if (data_in_flight()) error("data in flight at frequency change", "request while data in flight");
      if (dev.power_state != mdc_dev_model::PS_ACTIVE)
        error("power state at frequency change", "request in a power state");
      if (!dev.all_closed()) error("banks open at frequency change", "request with a bank open");
      if (dev.constraints_pending(last_edge))
        error("constraints pending at frequency change", "request before every timing constraint expired");
      if (dev.tset[phy_freq_fsp] == null) error("frequency change", "target set point has no timing set");
      else if (init_expected) begin
        // The handshake of an initialization is not a switch. The device
        // FSP is checked once initialization is done, and alternation
        // starts from FSP 0.
        init_expected      = 1'b0;
        fsp_at_last_switch = 0;
      end else if (check_mr_at_switch) begin
        if (dev.fsp_wr() != dev.fsp_op() || dev.fsp_op() == fsp_at_last_switch)
          error("FSP alternation", $sformatf(
                "MR16 %02h at the switch, previous FSP-OP %0d", dev.mr16, fsp_at_last_switch));
        if (dev.check_mr_table(dev.tset[phy_freq_fsp], $sformatf("switch to set point %0d", phy_freq_fsp)) != 0)
          error("mode registers at frequency change", "device FSP does not hold the target table");
        fsp_at_last_switch = dev.fsp_op();
      end
      freq_count  = int'(freq_ack_delay);
      freq_busy   = 1'b1;
      freq_target = phy_freq_fsp;
    end
    if (phy_freq_req && freq_req_q && phy_freq_fsp != freq_fsp_q) error("frequency change", "phy_freq_fsp changed");
    if (!phy_freq_req && freq_req_q && !phy_freq_ack) begin
      if (rst_n) error("frequency change", "request dropped before ack");
      else if (freq_busy) begin
        $display("phy%0d cycle %0d: frequency request withdrawn by a reset of the block, change abandoned", CH, cycle);
        freq_busy = 1'b0;
        aborted_changes++;
      end
    end
    if (freq_busy) begin
      if (freq_count > 0) freq_count--;
      else begin
        if (dev.tset[freq_target] != null) dev.switch_active(int'(freq_target));
        freq_changes++;
        freq_busy = 1'b0;
        phy_freq_ack <= 1'b1;
        freq_release = int'(release_delay);
        if (freq_release_late != 0) begin
          freq_release      = int'(freq_release_late);
          freq_release_late = 0;
        end
      end
    end
    if (!phy_freq_req && phy_freq_ack) begin
      if (freq_release > 0) freq_release--;
      else phy_freq_ack <= 1'b0;
    end
    freq_req_q = phy_freq_req;
    freq_fsp_q = phy_freq_fsp;
  endfunction

  // The PHY brings its device to idle with commands of its own, which the
  // device model checks like any other.
  function automatic void recovery_command(bit [4:0] op);
    $display("phy%0d cycle %0d: %s of the recovery handshake", CH, cycle, mdc_dev_model::op_name(op));
    void'(dev.command(op, 4'd0, 16'd0, 6'd0, 1'b0, 8'd0, 8'd0, last_edge, period, cycle));
  endfunction

  function automatic void init_handshake();
    if (phy_init_req && !init_req_q) begin
      if (phy_init_ack || phy_freq_ack || freq_busy || clkm_ack)
        error("recovery", "request while an acknowledge is high");
      rq.delete();
      wq.delete();
      beat1_due     = 1'b0;
      spurious_left = 0;
      init_step     = 1;
      recoveries++;
    end
    if (!phy_init_req && init_req_q && !phy_init_ack && rst_n) error("recovery", "request dropped before ack");
    if (init_step != 0 && !dev.constraints_pending(last_edge)) begin
      case (init_step)
        1: begin
          if (dev.power_state == mdc_dev_model::PS_POWER_DOWN) recovery_command(MDC_OP_PDX);
          else if (dev.power_state == mdc_dev_model::PS_SELF_REFRESH) recovery_command(MDC_OP_SRX);
          init_step = 2;
        end
        2: begin
          if (!dev.all_closed()) recovery_command(MDC_OP_PREA);
          init_step = 3;
        end
        default: begin
          init_step     = 0;
          init_expected = 1'b1;
          phy_init_ack <= 1'b1;
          init_release = int'(release_delay);
        end
      endcase
    end
    if (!phy_init_req && phy_init_ack) begin
      if (init_release > 0) init_release--;
      else phy_init_ack <= 1'b0;
    end
    init_req_q = phy_init_req;
  endfunction

  function automatic void upd_handshake();
    if (phy_upd_ack && !upd_ack_q) begin
      if (!phy_upd_req) error("PHY update", "ack without request");
      if (data_in_flight()) error("data in flight at PHY update", "ack while data in flight");
      if (dev.power_state != mdc_dev_model::PS_ACTIVE) error("power state at PHY update", "ack in a power state");
      upd_count = int'(upd_hold_cycles);
    end
    // A window that a reset of the block closes leaves the update undone, so
    // the request stays high and the update runs in full in the next window.
    if (!phy_upd_ack && upd_ack_q && phy_upd_req) begin
      if (rst_n) error("PHY update", "ack dropped before request");
      else begin
        $display("phy%0d cycle %0d: update window closed by a reset of the block, request kept", CH, cycle);
        interrupted_updates++;
      end
    end
    if (!phy_upd_req && upd_pending && !phy_upd_ack) begin
      phy_upd_req <= 1'b1;
      upd_pending = 1'b0;
      updates++;
    end
    if (phy_upd_req && phy_upd_ack) begin
      if (upd_count > 0) upd_count--;
      else phy_upd_req <= 1'b0;
    end
    upd_ack_q = phy_upd_ack;
  endfunction

  function automatic void train_handshake();
    if (phy_train_start && !train_start_q) begin
      if (!dev.all_closed()) error("banks open at retraining", "phy_train_start with a bank open");
      if (data_in_flight()) error("data in flight at retraining", "phy_train_start while data in flight");
      if (dev.power_state != mdc_dev_model::PS_ACTIVE) error("power state at retraining", "start in a power state");
      if (dev.constraints_pending(last_edge))
        error("constraints pending at retraining", "phy_train_start before every timing constraint expired");
      if (phy_train_done) error("retraining", "start while done still high");
      phy_train_req <= 1'b0;
      train_count   = int'(train_cycles);
      train_running = 1'b1;
      trainings++;
    end
    // A training that a reset of the block cuts short leaves the PHY
    // untrained, so it requests retraining again.
    if (!phy_train_start && train_start_q && !phy_train_done) begin
      if (rst_n) error("retraining", "start dropped before done");
      else begin
        $display("phy%0d cycle %0d: retraining cut short by a reset of the block, requested again", CH, cycle);
        train_running = 1'b0;
        train_pending = 1'b1;
        interrupted_trainings++;
      end
    end
    if (train_running && phy_train_start) begin
      if (train_count > 0) train_count--;
      else begin
        phy_train_done <= 1'b1;
        train_running = 1'b0;
        train_release = int'(release_delay);
      end
    end
    if (!phy_train_start && phy_train_done) begin
      if (train_release > 0) train_release--;
      else phy_train_done <= 1'b0;
    end
    if (train_pending && !phy_train_req && !phy_train_start && !phy_train_done) begin
      phy_train_req <= 1'b1;
      train_pending = 1'b0;
    end
    train_start_q = phy_train_start;
  endfunction

  // --------------------------------------------------------------------------
  // Cycle
  // --------------------------------------------------------------------------
  initial begin
    phy_rd_valid   = 1'b0;
    phy_rd_data    = '0;
    phy_freq_ack   = 1'b0;
    phy_upd_req    = 1'b0;
    phy_train_req  = 1'b0;
    phy_train_done = 1'b0;
    phy_init_ack   = 1'b0;
  end

  // The model has its own reset. Through a reset of the block it keeps its
  // device and its handshakes: read bursts in flight still return, writes
  // whose data can no longer come are dropped, and every acknowledge follows
  // its request as the protocol says.
  function automatic void model_reset();
    rq.delete();
    wq.delete();
    beat1_due     = 1'b0;
    spurious_left = 0;
    freq_req_q    = 1'b0;
    freq_busy     = 1'b0;
    init_req_q    = 1'b0;
    init_step     = 0;
    upd_ack_q     = 1'b0;
    upd_pending   = 1'b0;
    train_start_q = 1'b0;
    train_pending = 1'b0;
    train_running = 1'b0;
    freq_release  = 0;
    train_release = 0;
    init_release  = 0;
    phy_rd_valid   <= 1'b0;
    phy_rd_data    <= '0;
    phy_freq_ack   <= 1'b0;
    phy_upd_req    <= 1'b0;
    phy_train_req  <= 1'b0;
    phy_train_done <= 1'b0;
    phy_init_ack   <= 1'b0;
  endfunction

  always @(posedge clk) begin
    longint now;
    now       = $time;
    period    = (last_edge == 0) ? 0 : now - last_edge;
    last_edge = now;

    if (!model_rst_n) model_reset();
    else begin
      if (!rst_n) begin
        if (phy_cmd_valid) error("reset", "phy_cmd_valid high in reset");
        if (phy_wr_valid) error("reset", "phy_wr_valid high in reset");
        if (phy_freq_req || phy_upd_ack || phy_train_start || phy_init_req)
          error("reset", "handshake output high in reset");
        wq.delete();
        spurious_left = 0;
      end
      if (period > 0) dev.tick(now, period);
      if (clkm_ack) dev.clock_acked();
      if (!clkm_ack && clkm_ack_q) dev.mark_swap(now);
      clkm_ack_q = clkm_ack;
      if (rst_n) begin
        if (phy_cmd_valid) take_command();
        take_write_data();
        random_requests();
      end
      freq_handshake();
      init_handshake();
      upd_handshake();
      train_handshake();
      drive_read_data();
    end
    cycle++;
  end

endmodule
