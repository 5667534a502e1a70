// ============================================================================
// mdc_clkm_model.sv : clock manager model with per-set-point periods
// ============================================================================

module mdc_clkm_model (
    output logic       clk,
    input  logic       model_rst_n,
    input  logic       rst_n,
    input  logic       clkm_req,
    input  logic [1:0] clkm_fsp,
    output logic       clkm_ack
);

  // --------------------------------------------------------------------------
  // Periods in ps per set point, and knobs
  // --------------------------------------------------------------------------
  // With random_delays set, every request waits a delay drawn from
  // min_delay to max_delay cycles before clkm_ack rises. Otherwise it waits
  // switch_delay + lock_delay cycles, whose default sum is the longest
  // random delay. A late_delay above 0 replaces the delay of the next
  // request only, and is then cleared.
  int unsigned       period_ps             [4] = '{1667, 2500, 5000, 10000};
  int unsigned       current_ps;
  int unsigned       next_ps;
  int unsigned       min_delay = 3;
  int unsigned       max_delay = 40;
  int unsigned       switch_delay = 4;
  int unsigned       lock_delay = 36;
  int unsigned       release_delay = 0;
  int unsigned       late_delay = 0;
  bit                random_delays = 1'b1;
  bit                fatal_on_error = 1'b1;
  int                errors;
  int                switches;
  int                pairs                 [4] [4];
  int unsigned       delays                [$];
  bit          [1:0] clock_sp;
  longint            last_change_t;

  int                aborts;

  bit                req_q;
  bit          [1:0] fsp_q;
  int                count;
  bit                busy;
  int                release_count;

  function automatic void error(string msg);
    errors++;
    if (fatal_on_error) $fatal(1, "clock manager: %s", msg);
    else $display("clock manager: %s", msg);
  endfunction

  // The new period starts at the next rising edge.
  function automatic void set_period(int unsigned ps);
    next_ps = ps;
  endfunction

  function automatic void set_point(bit [1:0] sp);
    current_ps = period_ps[sp];
    next_ps    = period_ps[sp];
    clock_sp   = sp;
  endfunction

  // --------------------------------------------------------------------------
  // Clock
  // --------------------------------------------------------------------------
  initial begin
    if (current_ps == 0) current_ps = period_ps[0];
    if (next_ps == 0) next_ps = current_ps;
    clk = 1'b0;
    forever begin
      #(current_ps - current_ps / 2);
      current_ps = next_ps;
      clk = 1'b1;
      #(current_ps / 2);
      clk = 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Handshake
  // --------------------------------------------------------------------------
  // The cycle in which clkm_ack rises still has the old period, and every
  // later cycle has the period of the target (Interface Specification,
  // section 4.6). The period is set in the same edge that raises clkm_ack,
  // so it takes effect at the next rising edge.
  //
  // The model has its own reset and keeps its state through a reset of the
  // block. A request that a block reset withdraws before the acknowledge is
  // abandoned: no acknowledge follows and the period stays. An acknowledge
  // that is high falls release_delay cycles after the request, so it can
  // still be high after the block leaves reset.
  initial clkm_ack = 1'b0;

  always @(posedge clk) begin
    if (!model_rst_n) begin
      clkm_ack <= 1'b0;
      busy          = 1'b0;
      req_q         = 1'b0;
      release_count = 0;
    end else begin
      if (!rst_n && clkm_req) error("clkm_req high in reset");
      if (clkm_req && !req_q) begin
        if (clkm_ack) error("request while ack still high");
        busy  = 1'b1;
        count = random_delays ? int'($urandom_range(max_delay, min_delay)) : int'(switch_delay + lock_delay);
        if (late_delay != 0) begin
          count      = int'(late_delay);
          late_delay = 0;
        end
        delays.push_back(count);
      end
      if (clkm_req && req_q && clkm_fsp != fsp_q) error("clkm_fsp changed during a request");
      if (!clkm_req && req_q && !clkm_ack) begin
        if (rst_n) error("request dropped before ack");
        else if (busy) begin
          $display("clock manager: request withdrawn by a reset of the block, change abandoned");
          busy = 1'b0;
          aborts++;
        end
      end
      if (busy) begin
        if (count > 1) count--;
        else begin
          set_period(period_ps[clkm_fsp]);
          pairs[clock_sp][clkm_fsp]++;
          clock_sp      = clkm_fsp;
          last_change_t = $time;
          switches++;
          busy = 1'b0;
          clkm_ack <= 1'b1;
          release_count = int'(release_delay);
        end
      end
      if (!clkm_req && clkm_ack) begin
        if (release_count > 0) release_count--;
        else clkm_ack <= 1'b0;
      end
      req_q = clkm_req;
      fsp_q = clkm_fsp;
    end
  end

endmodule
