// ============================================================================
// tb_phy_if.sv : PHY interface unit testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_phy_if;

  `include "mdc_defs.vh"
  `include "mdc_tset.vh"
  `include "mdc_regmap.vh"

  localparam int CAPTURE_DEPTH = 24;
  localparam int LAUNCH_DEPTH = 32;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int ANSWER_SLACK = 64;
  // Read input register between the PHY pins and the capture logic
  localparam int INPUT_LAT = 1;

  // Fault kinds injected by the PHY model
  localparam int FAULT_NONE = 0;
  localparam int FAULT_DROP = 1;
  localparam int FAULT_LATE1 = 2;
  localparam int FAULT_LATE2 = 3;
  localparam int FAULT_EARLY = 4;
  localparam int FAULT_NOBEAT1 = 5;
  localparam int FAULT_STRAY = 6;

  // ==========================================================================
  // Clock, reset and configuration
  // ==========================================================================
  logic clk;
  logic rst_n;
  logic init_done;
  int cyc;

  int cfg_wdly;
  int cfg_rdly;
  int cfg_rwin;
  int cfg_max_lat;
  bit cfg_retrain;

  logic [511:0] tset_active;
  logic [31:0] cfg_phy;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cyc <= cyc + 1;

  always_comb begin
    tset_active = '0;
    tset_active[TS_WDLY_LSB+:TS_WDLY_W] = cfg_wdly[TS_WDLY_W-1:0];
    tset_active[TS_RDLY_LSB+:TS_RDLY_W] = cfg_rdly[TS_RDLY_W-1:0];
    tset_active[TS_RWIN_LSB+:TS_RWIN_W] = cfg_rwin[TS_RWIN_W-1:0];
    cfg_phy = '0;
    cfg_phy[PHY_MAX_LAT_LSB+:8] = cfg_max_lat[7:0];
    cfg_phy[PHY_AUTO_RETRAIN] = cfg_retrain;
  end

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic         pick_valid;
  logic [  4:0] pick_op;
  logic [  3:0] pick_bank;
  logic [ 15:0] pick_row;
  logic [  5:0] pick_col;
  logic         pick_ap;
  logic [  7:0] pick_mra;
  logic [  7:0] pick_mrop;
  logic [  1:0] pick_port;
  logic [  6:0] pick_bslot;
  logic         pick_maint;
  logic [  1:0] pick_mreq;

  logic         slot_valid;
  logic [  4:0] slot_op;
  logic [  3:0] slot_bank;
  logic [ 15:0] slot_row;
  logic [  5:0] slot_col;
  logic         slot_ap;
  logic [  7:0] slot_mra;
  logic [  7:0] slot_mrop;
  logic [  1:0] slot_port;
  logic [  6:0] slot_bslot;
  logic         slot_maint;
  logic [  1:0] slot_mreq;

  logic         phy_cmd_valid;
  logic [  4:0] phy_cmd_op;
  logic [  3:0] phy_cmd_bank;
  logic [ 15:0] phy_cmd_row;
  logic [  5:0] phy_cmd_col;
  logic         phy_cmd_ap;
  logic [  7:0] phy_cmd_mra;
  logic [  7:0] phy_cmd_mrop;

  logic         wb_rd_valid;
  logic [  1:0] wb_rd_port;
  logic [  6:0] wb_rd_bslot;
  logic [255:0] wb_rd_data;
  logic [ 31:0] wb_rd_strb;
  logic         phy_wr_valid;
  logic [127:0] phy_wr_data;
  logic [ 15:0] phy_wr_mask;

  logic         phy_rd_valid;
  logic [127:0] phy_rd_data;
  logic         rb_wr_valid;
  logic [  1:0] rb_wr_port;
  logic [  6:0] rb_wr_bslot;
  logic [255:0] rb_wr_data;
  logic         rb_wr_err;
  logic         mrr_valid;
  logic [  1:0] mrr_mreq;
  logic [  7:0] mrr_data;
  logic         mrr_err;

  logic         pif_rd_block;
  logic         pif_idle;
  logic         ev_oos;
  logic         st_oos;
  logic         oos_train_req;
  logic         oos_train_done;

  mdc_phy_if #(
      .LAUNCH_DEPTH (LAUNCH_DEPTH),
      .CAPTURE_DEPTH(CAPTURE_DEPTH)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .tset_active   (tset_active),
      .cfg_phy       (cfg_phy),
      .slot_valid    (slot_valid),
      .slot_op       (slot_op),
      .slot_bank     (slot_bank),
      .slot_row      (slot_row),
      .slot_col      (slot_col),
      .slot_ap       (slot_ap),
      .slot_mra      (slot_mra),
      .slot_mrop     (slot_mrop),
      .slot_port     (slot_port),
      .slot_bslot    (slot_bslot),
      .slot_maint    (slot_maint),
      .slot_mreq     (slot_mreq),
      .phy_cmd_valid (phy_cmd_valid),
      .phy_cmd_op    (phy_cmd_op),
      .phy_cmd_bank  (phy_cmd_bank),
      .phy_cmd_row   (phy_cmd_row),
      .phy_cmd_col   (phy_cmd_col),
      .phy_cmd_ap    (phy_cmd_ap),
      .phy_cmd_mra   (phy_cmd_mra),
      .phy_cmd_mrop  (phy_cmd_mrop),
      .wb_rd_valid   (wb_rd_valid),
      .wb_rd_port    (wb_rd_port),
      .wb_rd_bslot   (wb_rd_bslot),
      .wb_rd_data    (wb_rd_data),
      .wb_rd_strb    (wb_rd_strb),
      .phy_wr_valid  (phy_wr_valid),
      .phy_wr_data   (phy_wr_data),
      .phy_wr_mask   (phy_wr_mask),
      .phy_rd_valid  (phy_rd_valid),
      .phy_rd_data   (phy_rd_data),
      .rb_wr_valid   (rb_wr_valid),
      .rb_wr_port    (rb_wr_port),
      .rb_wr_bslot   (rb_wr_bslot),
      .rb_wr_data    (rb_wr_data),
      .rb_wr_err     (rb_wr_err),
      .mrr_valid     (mrr_valid),
      .mrr_mreq      (mrr_mreq),
      .mrr_data      (mrr_data),
      .mrr_err       (mrr_err),
      .pif_rd_block  (pif_rd_block),
      .pif_idle      (pif_idle),
      .ev_oos        (ev_oos),
      .st_oos        (st_oos),
      .oos_train_req (oos_train_req),
      .oos_train_done(oos_train_done)
  );

  // Scheduler slot register. The scheduler picks no traffic command before
  // initialization has finished, so the model drops one.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid <= 1'b0;
      slot_op    <= MDC_OP_NOP;
    end else begin
      slot_valid <= pick_valid && (init_done || pick_maint);
      slot_op    <= (pick_valid && (init_done || pick_maint)) ? pick_op : MDC_OP_NOP;
      slot_bank  <= pick_bank;
      slot_row   <= pick_row;
      slot_col   <= pick_col;
      slot_ap    <= pick_ap;
      slot_mra   <= pick_mra;
      slot_mrop  <= pick_mrop;
      slot_port  <= pick_port;
      slot_bslot <= pick_bslot;
      slot_maint <= pick_maint;
      slot_mreq  <= pick_mreq;
    end
  end

  // ==========================================================================
  // RAM wrapper, flop build
  // ==========================================================================
  // The RAM wrapper runs its own traffic beside the unit, so that the default
  // build of the wrapper is checked here and the tiled build in its own test.
  logic [3:0] ram_done;
  int ram_errors[4];
  logic ram_start;

  ram_check #(
      .DEPTH (48),
      .WIDTH (256),
      .ADDR_W(6)
  ) u_ram_rb_cpu (
      .clk(clk),
      .start(ram_start),
      .done(ram_done[0]),
      .errors(ram_errors[0])
  );
  ram_check #(
      .DEPTH (128),
      .WIDTH (256),
      .ADDR_W(7)
  ) u_ram_rb_npu (
      .clk(clk),
      .start(ram_start),
      .done(ram_done[1]),
      .errors(ram_errors[1])
  );
  ram_check #(
      .DEPTH (16),
      .WIDTH (288),
      .ADDR_W(4)
  ) u_ram_wb_cpu (
      .clk(clk),
      .start(ram_start),
      .done(ram_done[2]),
      .errors(ram_errors[2])
  );
  ram_check #(
      .DEPTH (32),
      .WIDTH (288),
      .ADDR_W(5)
  ) u_ram_wb_npu (
      .clk(clk),
      .start(ram_start),
      .done(ram_done[3]),
      .errors(ram_errors[3])
  );

  // ==========================================================================
  // Test state
  // ==========================================================================
  typedef struct {
    bit           maint;
    int           port;
    int           bslot;
    int           mreq;
    int           issue;
    int           close;
    logic [127:0] beat0;
    logic [127:0] beat1;
    bit           fault;
    bit           oos_seen;
  } read_t;

  typedef struct {
    bit valid;
    bit maint;
    logic [4:0] op;
    logic [3:0] bank;
    logic [15:0] row;
    logic [5:0] col;
    bit ap;
    logic [7:0] mra;
    logic [7:0] mrop;
    int port;
    int bslot;
    int mreq;
  } pick_t;

  typedef struct {
    int port;
    int bslot;
    int issue;
  } write_t;

  read_t read_queue[$];
  write_t write_queue[$];
  pick_t pick_log[int];

  // PHY model schedules, keyed by cycle
  logic [127:0] phy_beats[int];
  logic [143:0] wr_expect[int];
  logic [287:0] wb_return[int];
  int phy_next_free;

  // Port buffers
  int rd_slots[4] = '{48, 128, 48, 16};
  int wr_slots[4] = '{16, 32, 16, 4};
  bit rd_busy[4][128];
  bit wr_busy[4][32];
  logic [255:0] wr_data_mem[4][32];
  logic [31:0] wr_strb_mem[4][32];

  // Traffic control
  bit traffic_on;
  int read_weight;
  int fault_rate;
  int last_col_pick;
  int last_read_cmd;

  // Fault bookkeeping
  bit fault_pending;
  int fault_deadline;
  int fault_kind_next;
  int quiet_until;
  bit st_oos_prev;
  bit train_req_prev;
  bit train_done_prev;
  int train_delay;
  int last_close;
  int last_data;
  bit garbage_on;
  bit train_req_prev_drive;

  // Results
  int errors;
  int n_reads_ok;
  int n_reads_err;
  int n_mrr_ok;
  int n_mrr_err;
  int n_writes;
  int n_faults;
  int n_oos;
  int n_train;
  int n_block_full;
  int n_fault_kind[7];
  int max_capture;

  task automatic fail(input string msg);
    $display("ERROR cycle %0d: %s", cyc, msg);
    errors++;
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  function automatic logic [127:0] rand128();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  // ==========================================================================
  // Scheduler model (drives picks at the falling edge)
  // ==========================================================================
  function automatic int free_rd_slot(int port);
    int base;
    base = $urandom_range(0, rd_slots[port] - 1);
    for (int i = 0; i < rd_slots[port]; i++) begin
      int s;
      s = (base + i) % rd_slots[port];
      if (!rd_busy[port][s]) return s;
    end
    return -1;
  endfunction

  function automatic int free_wr_slot(int port);
    int base;
    base = $urandom_range(0, wr_slots[port] - 1);
    for (int i = 0; i < wr_slots[port]; i++) begin
      int s;
      s = (base + i) % wr_slots[port];
      if (!wr_busy[port][s]) return s;
    end
    return -1;
  endfunction

  task automatic drive_pick();
    pick_t p;
    int    roll;
    bit    col_ok;
    p = '{default: 0};
    p.row = 16'($urandom);
    p.bank = 4'($urandom);
    p.col = 6'($urandom);
    p.mra = 8'($urandom);
    p.mrop = 8'($urandom);
    p.mreq = $urandom_range(0, 3);

    col_ok = (cyc - last_col_pick) >= 2;
    roll = $urandom_range(0, 99);

    if (traffic_on) begin
      if (roll < read_weight) begin
        if (col_ok && !pif_rd_block) begin
          p.port  = $urandom_range(0, 3);
          p.bslot = free_rd_slot(p.port);
          if (p.bslot >= 0) begin
            p.valid = 1;
            p.op = MDC_OP_RD;
            p.ap = $urandom_range(0, 1);
          end
        end
      end else if (roll < read_weight + 25) begin
        if (col_ok) begin
          p.port  = $urandom_range(0, 3);
          p.bslot = free_wr_slot(p.port);
          if (p.bslot >= 0) begin
            p.valid = 1;
            p.op = ($urandom_range(0, 3) == 0) ? MDC_OP_MWR : MDC_OP_WR;
            wr_busy[p.port][p.bslot] = 1;
            wr_data_mem[p.port][p.bslot] = {rand128(), rand128()};
            wr_strb_mem[p.port][p.bslot] = (p.op == MDC_OP_WR) ? '1 : $urandom;
          end
        end
      end else if (roll < read_weight + 28) begin
        if (col_ok && !pif_rd_block && init_done) begin
          p.valid = 1;
          p.maint = 1;
          p.op = MDC_OP_MRR;
        end
      end else if (roll < read_weight + 40) begin
        p.valid = 1;
        p.op = ($urandom_range(0, 2) == 0) ? MDC_OP_PRE : MDC_OP_ACT;
        p.maint = ($urandom_range(0, 7) == 0);
      end
    end

    if (p.valid && (p.op == MDC_OP_RD || p.op == MDC_OP_MRR)) begin
      if (!p.maint) rd_busy[p.port][p.bslot] = 1;
    end
    if (p.valid && (p.op inside {MDC_OP_RD, MDC_OP_WR, MDC_OP_MWR, MDC_OP_MRR})) begin
      last_col_pick = cyc;
    end

    pick_log[cyc] = p;
    pick_valid = p.valid;
    pick_op = p.op;
    pick_bank = p.bank;
    pick_row = p.row;
    pick_col = p.col;
    pick_ap = p.ap;
    pick_mra = p.mra;
    pick_mrop = p.mrop;
    pick_port = 2'(p.port);
    pick_bslot = 7'(p.bslot);
    pick_maint = p.maint;
    pick_mreq = 2'(p.mreq);
  endtask

  // ==========================================================================
  // PHY read model and write buffer (drive at the falling edge)
  // ==========================================================================
  task automatic drive_phy();
    if (phy_beats.exists(cyc)) begin
      phy_rd_valid = 1'b1;
      phy_rd_data  = phy_beats[cyc];
      phy_beats.delete(cyc);
    end else begin
      phy_rd_valid = garbage_on && ($urandom_range(0, 9) == 0);
      phy_rd_data  = rand128();
    end

    // Calibration manager answers a retraining request after a while
    oos_train_done = 1'b0;
    if (oos_train_req && (!train_req_prev_drive || train_delay < 0))
      train_delay = $urandom_range(2, 40);
    if (oos_train_req) begin
      if (train_delay == 0) oos_train_done = 1'b1;
      train_delay--;
    end
    train_req_prev_drive = oos_train_req;

    if (wb_return.exists(cyc)) begin
      {wb_rd_strb, wb_rd_data} = wb_return[cyc];
      wb_return.delete(cyc);
    end else begin
      wb_rd_strb = $urandom;
      wb_rd_data = {rand128(), rand128()};
    end
  endtask

  function automatic int pick_fault();
    int k;
    k = $urandom_range(FAULT_DROP, FAULT_NOBEAT1);
    return k;
  endfunction

  // Schedule the burst of a read seen on the command port in cycle t
  task automatic phy_schedule_read(input int t, inout read_t r);
    int open;
    int close;
    int start;
    int fault;
    bit send_beat1;

    open = t + cfg_rdly;
    close = open + cfg_rwin;
    r.close = close;
    start = open + $urandom_range(0, cfg_rwin);
    if (start < phy_next_free) start = phy_next_free;
    send_beat1 = 1;
    fault = FAULT_NONE;

    if (traffic_on && !fault_pending && !st_oos && (cyc >= quiet_until) && (fault_rate > 0)
        && ($urandom_range(
            0, 999
        ) < fault_rate)) begin
      fault = pick_fault();
      if (fault == FAULT_EARLY && (open - 1 < phy_next_free || open - 1 <= t)) fault = FAULT_LATE1;
    end

    case (fault)
      FAULT_DROP: start = -1;
      FAULT_LATE1: start = (close + 1 > phy_next_free) ? close + 1 : phy_next_free;
      FAULT_LATE2: start = (close + 2 > phy_next_free) ? close + 2 : phy_next_free;
      FAULT_EARLY: start = open - 1;
      FAULT_NOBEAT1: send_beat1 = 0;
      default: ;
    endcase

    if (fault != FAULT_NONE) begin
      r.fault = 1;
      fault_pending = 1;
      fault_deadline = close + 4;
      n_faults++;
      n_fault_kind[fault]++;
    end else if (start > close) begin
      // In-order return pushed this burst out of its window behind a faulty one
      r.fault = 1;
      if (!fault_pending && !st_oos) fail("PHY model could not meet a window without a fault");
    end

    if (start >= 0) begin
      phy_beats[start] = r.beat0;
      if (send_beat1) phy_beats[start+1] = r.beat1;
      phy_next_free = start + 2;
    end
  endtask

  // A burst with nothing outstanding
  task automatic phy_stray_burst();
    int start;
    start = cyc + 2;
    if (start < phy_next_free) return;
    phy_beats[start] = rand128();
    phy_beats[start+1] = rand128();
    phy_next_free = start + 2;
    fault_pending = 1;
    fault_deadline = start + 3;
    n_faults++;
    n_fault_kind[FAULT_STRAY]++;
  endtask

  // ==========================================================================
  // Monitor and checks (sample at the rising edge)
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n) monitor();
  end

  task automatic monitor();
    pick_t p;
    read_t r;
    write_t w;
    bit accepted;

    // Slot register and command port
    accepted = 0;
    if (pick_log.exists(cyc - 1)) begin
      p = pick_log[cyc-1];
      pick_log.delete(cyc - 1);
      accepted = p.valid && (init_done || p.maint);
    end
    if (phy_cmd_valid !== accepted)
      fail($sformatf("phy_cmd_valid %b, expected %b", phy_cmd_valid, accepted));
    if (accepted) begin
      if (phy_cmd_op !== p.op || phy_cmd_bank !== p.bank || phy_cmd_row !== p.row
          || phy_cmd_col !== p.col || phy_cmd_ap !== p.ap || phy_cmd_mra !== p.mra
          || phy_cmd_mrop !== p.mrop)
        fail("command port fields differ from the pick");
    end else if (p.valid && p.op == MDC_OP_RD && !p.maint) begin
      rd_busy[p.port][p.bslot] = 0;
    end else if (p.valid && (p.op == MDC_OP_WR || p.op == MDC_OP_MWR)) begin
      wr_busy[p.port][p.bslot] = 0;
    end

    // Commands seen by the PHY
    if (accepted && (p.op == MDC_OP_WR || p.op == MDC_OP_MWR)) begin
      logic [255:0] d;
      logic [ 31:0] s;
      d = wr_data_mem[p.port][p.bslot];
      s = wr_strb_mem[p.port][p.bslot];
      if (wr_expect.exists(cyc + cfg_wdly) || wr_expect.exists(cyc + cfg_wdly + 1))
        fail("write data beats of two writes overlap in the test");
      wr_expect[cyc+cfg_wdly]   = {~s[15:0], d[127:0]};
      wr_expect[cyc+cfg_wdly+1] = {~s[31:16], d[255:128]};
      write_queue.push_back('{p.port, p.bslot, cyc});
      n_writes++;
    end

    if (accepted && (p.op == MDC_OP_RD || p.op == MDC_OP_MRR)) begin
      if (last_read_cmd >= 0 && (cyc - last_read_cmd) <= cfg_rwin)
        fail($sformatf("reads %0d cycles apart with RWIN %0d", cyc - last_read_cmd, cfg_rwin));
      last_read_cmd = cyc;
      r = '{default: 0};
      r.maint = (p.op == MDC_OP_MRR);
      r.port = p.port;
      r.bslot = p.bslot;
      r.mreq = p.mreq;
      r.issue = cyc;
      r.beat0 = rand128();
      r.beat1 = rand128();
      phy_schedule_read(cyc, r);
      read_queue.push_back(r);
      if (r.close > last_close) last_close = r.close;
    end

    // Write-buffer reads
    if (wb_rd_valid) begin
      if (write_queue.size() == 0) begin
        fail("write-buffer read with no write pending");
      end else begin
        w = write_queue.pop_front();
        if (wb_rd_port !== 2'(w.port) || wb_rd_bslot !== 7'(w.bslot))
          fail("write-buffer read of the wrong slot");
        wb_return[cyc+MDC_WB_RD_LAT] = {wr_strb_mem[w.port][w.bslot], wr_data_mem[w.port][w.bslot]};
        wr_busy[w.port][w.bslot] = 0;
      end
    end

    // Write data on the PHY
    if (wr_expect.exists(cyc)) begin
      if (phy_wr_valid !== 1'b1) begin
        fail("write beat missing");
      end else if ({phy_wr_mask, phy_wr_data} !== wr_expect[cyc]) begin
        fail("write beat data or mask wrong");
      end
      wr_expect.delete(cyc);
    end else if (phy_wr_valid !== 1'b0) begin
      fail("write beat with nothing expected");
    end

    // Read results
    if (rb_wr_valid && mrr_valid) fail("read-buffer write and MRR result in one cycle");
    if (rb_wr_valid || mrr_valid) begin
      if (read_queue.size() == 0) begin
        fail("read result with no read outstanding");
      end else begin
        r = read_queue.pop_front();
        check_result(r);
      end
    end
    if (read_queue.size() > 0 && cyc > read_queue[0].close + cfg_max_lat + ANSWER_SLACK)
      fail("read not answered in time");

    // Out-of-step events
    if (ev_oos) begin
      n_oos++;
      if (!fault_pending) fail("out of step without a fault");
      fault_pending = 0;
    end
    if (fault_pending && cyc > fault_deadline) begin
      fail("fault not detected");
      fault_pending = 0;
    end
    if (st_oos || ev_oos) begin
      foreach (read_queue[i]) read_queue[i].oos_seen = 1;
    end
    if (st_oos && !pif_rd_block) fail("reads not blocked during recovery");
    if (oos_train_req && !pif_rd_block) fail("reads not blocked before retraining");
    if (oos_train_req && !train_req_prev) begin
      n_train++;
      if (!(st_oos_prev && !st_oos && cfg_retrain))
        fail("retraining requested outside recovery end");
    end
    if (st_oos_prev && !st_oos) begin
      int expect_end;
      expect_end = ((last_close > last_data) ? last_close : last_data) + cfg_max_lat + INPUT_LAT + 1;
      if (cyc != expect_end)
        fail($sformatf(
             "recovery ended at %0d, expected %0d (close %0d data %0d lat %0d)",
             cyc,
             expect_end,
             last_close,
             last_data,
             cfg_max_lat
             ));
      if (cfg_retrain && !oos_train_req) fail("no retraining request at recovery end");
      quiet_until = cyc + 20;
    end
    if (train_req_prev && !oos_train_req && !train_done_prev)
      fail("retraining request dropped early");
    if (train_req_prev && train_done_prev && oos_train_req && !(st_oos_prev && !st_oos))
      fail("retraining request held after done");
    st_oos_prev = st_oos;
    train_req_prev = oos_train_req;
    train_done_prev = oos_train_done;
    if (phy_rd_valid && init_done) last_data = cyc;
    if (!init_done && ev_oos) fail("read data before initialization not ignored");

    // Capture occupancy
    if (read_queue.size() > max_capture) max_capture = read_queue.size();
    if (pif_rd_block && dut.capture_count >= CAPTURE_DEPTH - 2) n_block_full++;
  endtask

  task automatic check_result(input read_t r);
    if (rb_wr_valid) begin
      if (r.maint) begin
        fail("MRR answered on the read-buffer port");
        return;
      end
      if (rb_wr_port !== 2'(r.port) || rb_wr_bslot !== 7'(r.bslot))
        fail($sformatf(
             "read routed to port %0d slot %0d, expected %0d/%0d",
             rb_wr_port,
             rb_wr_bslot,
             r.port,
             r.bslot
             ));
      rd_busy[r.port][r.bslot] = 0;
      if (rb_wr_err) begin
        n_reads_err++;
        if (!r.oos_seen) fail("read answered with error outside recovery");
        if (rb_wr_data !== '0) fail("error answer carries data");
      end else begin
        n_reads_ok++;
        if (r.fault) fail("faulty read answered OKAY");
        if (r.oos_seen) fail("read outstanding at detection answered OKAY");
        if (rb_wr_data !== {r.beat1, r.beat0})
          fail("read answered OKAY with data of another burst");
      end
    end else begin
      if (!r.maint) begin
        fail("read answered on the MRR port");
        return;
      end
      if (mrr_mreq !== 2'(r.mreq)) fail("MRR result to the wrong requester");
      if (mrr_err) begin
        n_mrr_err++;
        if (!r.oos_seen) fail("MRR marked invalid outside recovery");
      end else begin
        n_mrr_ok++;
        if (r.fault) fail("faulty MRR returned as valid");
        if (r.oos_seen) fail("MRR outstanding at detection returned as valid");
        if (mrr_data !== r.beat0[7:0]) fail("MRR data wrong");
      end
    end
  endtask

  // ==========================================================================
  // Phases
  // ==========================================================================
  task automatic clear_models();
    read_queue.delete();
    write_queue.delete();
    pick_log.delete();
    phy_beats.delete();
    wr_expect.delete();
    wb_return.delete();
    foreach (rd_busy[i, j]) rd_busy[i][j] = 0;
    foreach (wr_busy[i, j]) wr_busy[i][j] = 0;
    phy_next_free = 0;
    fault_pending = 0;
    last_read_cmd = -1000;
    last_col_pick = -1000;
    st_oos_prev = 0;
    train_req_prev = 0;
    train_done_prev = 0;
    train_req_prev_drive = 0;
    last_close = -1000;
    last_data = -1000;
  endtask

  task automatic apply_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    pick_valid = 1'b0;
    phy_rd_valid = 1'b0;
    oos_train_done = 1'b0;
    traffic_on = 0;
    clear_models();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic run_cycles(input int n);
    repeat (n) begin
      @(negedge clk);
      drive_pick();
      drive_phy();
      if (traffic_on && !fault_pending && !st_oos && cyc >= quiet_until && fault_rate > 0
          && read_queue.size() == 0 && phy_beats.size() == 0 && $urandom_range(
              0, 999
          ) < 3)
        phy_stray_burst();
    end
  endtask

  task automatic drain();
    int guard;
    traffic_on = 0;
    guard = 0;
    do begin
      run_cycles(1);
      guard++;
      if (guard > 2000)
        $fatal(
            1, "drain did not finish: reads %0d writes %0d", read_queue.size(), write_queue.size()
        );
    end while (!(pif_idle && read_queue.size() == 0 && write_queue.size() == 0 && wr_expect.size()
                 == 0 && phy_beats.size() == 0 && !fault_pending && !oos_train_req));
    run_cycles(4);
  endtask

  task automatic phase(input int wdly, input int rdly, input int rwin, input int max_lat,
                       input bit retrain, input int rate, input int rd_weight, input int cycles);
    int oos_before;
    int train_before;
    int ok_before;
    oos_before = n_oos;
    train_before = n_train;
    ok_before = n_reads_ok;
    cfg_wdly = wdly;
    cfg_rdly = rdly;
    cfg_rwin = rwin;
    cfg_max_lat = max_lat;
    cfg_retrain = retrain;
    fault_rate = rate;
    read_weight = rd_weight;
    traffic_on = 1;
    run_cycles(cycles);
    drain();

    // Traffic resumes after the last recovery
    if (rate > 0) begin
      int ok_mid;
      ok_mid = n_reads_ok;
      fault_rate = 0;
      traffic_on = 1;
      run_cycles(300);
      drain();
      if (n_reads_ok == ok_mid) fail("no good read after the last recovery");
    end
    $display(
        "phase WDLY %0d RDLY %0d RWIN %0d MAX_LAT %0d: reads ok %0d, out-of-step %0d, retrain %0d",
        wdly, rdly, rwin, max_lat, n_reads_ok - ok_before, n_oos - oos_before,
        n_train - train_before);
    if (n_reads_ok == ok_before) fail("phase returned no good read");
    if (!retrain && n_train != train_before) fail("retraining requested with AUTO_RETRAIN clear");
    if (retrain && n_oos != oos_before && n_train == train_before)
      fail("no retraining request after recovery");
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin : main
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cyc = 0;
    ram_start = 1'b0;
    rst_n = 1'b0;
    init_done = 1'b0;
    traffic_on = 0;
    fault_rate = 0;
    quiet_until = 0;
    pick_valid = 1'b0;
    phy_rd_valid = 1'b0;
    oos_train_done = 1'b0;
    garbage_on = 0;
    cfg_wdly = 4;
    cfg_rdly = 6;
    cfg_rwin = 0;
    cfg_max_lat = 4;
    cfg_retrain = 1;
    clear_models();
    ram_start = 1'b1;
    apply_reset(5);

    // Read data is ignored until initialization is done
    read_weight = 40;
    traffic_on  = 1;
    garbage_on  = 1;
    run_cycles(300);
    garbage_on = 0;
    drain();
    init_done = 1'b1;

    // Write and read latencies, no faults
    phase(4, 6, 0, 4, 1, 0, 40, 3000);
    phase(5, 9, 1, 4, 1, 0, 40, 3000);
    phase(9, 14, 3, 4, 1, 0, 40, 3000);
    phase(33, 40, 2, 4, 1, 0, 30, 3000);
    phase(63, 7, 1, 4, 1, 0, 30, 3000);

    // Capture backpressure
    phase(6, 60, 1, 4, 1, 0, 70, 4000);
    if (n_block_full == 0) fail("capture queue never filled to its admission limit");

    // Fault injection
    phase(4, 8, 1, 6, 1, 40, 45, 20000);
    phase(7, 12, 2, 3, 0, 40, 45, 20000);
    phase(12, 20, 3, 8, 1, 40, 45, 20000);
    phase(20, 5, 0, 2, 1, 40, 45, 20000);

    // Reset in mid-traffic, then a read in the first cycle after reset
    cfg_rdly   = 10;
    cfg_rwin   = 1;
    traffic_on = 1;
    fault_rate = 0;
    run_cycles(500);
    apply_reset(3);
    if (rb_wr_valid || mrr_valid || phy_wr_valid || phy_cmd_valid || st_oos || wb_rd_valid)
      fail("outputs active after reset");
    traffic_on  = 1;
    read_weight = 60;
    run_cycles(2000);
    drain();

    foreach (n_fault_kind[k]) begin
      if (k != FAULT_NONE && n_fault_kind[k] == 0)
        fail($sformatf("fault kind %0d never injected", k));
    end
    if (n_oos != n_faults) fail($sformatf("%0d faults but %0d recoveries", n_faults, n_oos));
    if (n_mrr_ok == 0 || n_mrr_err == 0 || n_reads_err == 0) fail("result kinds not all seen");
    if (!(&ram_done)) fail("RAM wrapper checks did not finish");
    foreach (ram_errors[i]) if (ram_errors[i] != 0) fail("RAM wrapper check failed");
    if (u_ram_rb_npu.u_ram.USE_MACROS != 0) fail("flop build of the RAM wrapper uses macros");

    $display(
        "RESULT reads ok %0d err %0d, MRR ok %0d err %0d, writes %0d, faults %0d, recoveries %0d",
        n_reads_ok, n_reads_err, n_mrr_ok, n_mrr_err, n_writes, n_faults, n_oos);
    $display("RESULT fault kinds drop %0d late1 %0d late2 %0d early %0d no-beat1 %0d stray %0d",
             n_fault_kind[1], n_fault_kind[2], n_fault_kind[3], n_fault_kind[4], n_fault_kind[5],
             n_fault_kind[6]);
    if (errors != 0) $fatal(1, "FAIL with %0d errors", errors);
    $display("PASS tb_phy_if");
    $finish;
  end

  // Watchdog
  initial begin
    #(2 * WATCHDOG_CYCLES);
    $fatal(1, "watchdog expired at cycle %0d", cyc);
  end

endmodule
