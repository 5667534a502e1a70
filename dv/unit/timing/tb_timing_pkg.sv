// ============================================================================
// tb_timing_pkg.sv : rule scoreboard for the bank timing engine
// ============================================================================

package tb_timing_pkg;

`include "mdc_defs.vh"
`include "mdc_tset.vh"

  // ==========================================================================
  // Fields and rule scoreboard constants
  // ==========================================================================

  localparam int F_TRCD     = 0;
  localparam int F_TRAS     = 1;
  localparam int F_TRC      = 2;
  localparam int F_TRPPB    = 3;
  localparam int F_TRPAB    = 4;
  localparam int F_TRRD     = 5;
  localparam int F_TFAW     = 6;
  localparam int F_TPPD     = 7;
  localparam int F_TCCDL    = 8;
  localparam int F_TCCDS    = 9;
  localparam int F_TCCDMW   = 10;
  localparam int F_TRTW     = 11;
  localparam int F_TWTRL    = 12;
  localparam int F_TWTRS    = 13;
  localparam int F_TRTP     = 14;
  localparam int F_TWTP     = 15;
  localparam int F_TRDAACT  = 16;
  localparam int F_TWRAACT  = 17;
  localparam int F_TMRW     = 18;
  localparam int F_TMRD     = 19;
  localparam int F_TRFCAB   = 20;
  localparam int F_TRFCPB   = 21;
  localparam int F_TPBR2PBR = 22;
  localparam int F_TPBR2ACT = 23;
  localparam int F_TXP      = 24;
  localparam int F_TCKE     = 25;
  localparam int F_TSR      = 26;
  localparam int F_TXSR     = 27;
  localparam int F_TZQLAT   = 28;
  localparam int F_TZQCAL   = 29;
  localparam int F_CAACT    = 30;
  localparam int F_CACOL    = 31;
  localparam int F_CAPRE    = 32;
  localparam int F_CAREF    = 33;
  localparam int F_CAMR     = 34;
  localparam int F_CAOTH    = 35;
  localparam int F_RWIN     = 36;
  localparam int NUM_FIELDS = 37;

  localparam int NUM_OPS    = 17;
  localparam longint NEVER  = -64'sd1000000;
  localparam int WATCHDOG   = 400000;

  localparam int FIELD_LSB [NUM_FIELDS] = '{
      TS_TRCD_LSB, TS_TRAS_LSB, TS_TRC_LSB, TS_TRPPB_LSB, TS_TRPAB_LSB,
      TS_TRRD_LSB, TS_TFAW_LSB, TS_TPPD_LSB, TS_TCCDL_LSB, TS_TCCDS_LSB,
      TS_TCCDMW_LSB, TS_TRTW_LSB, TS_TWTRL_LSB, TS_TWTRS_LSB, TS_TRTP_LSB,
      TS_TWTP_LSB, TS_TRDAACT_LSB, TS_TWRAACT_LSB, TS_TMRW_LSB, TS_TMRD_LSB,
      TS_TRFCAB_LSB, TS_TRFCPB_LSB, TS_TPBR2PBR_LSB, TS_TPBR2ACT_LSB, TS_TXP_LSB,
      TS_TCKE_LSB, TS_TSR_LSB, TS_TXSR_LSB, TS_TZQLAT_LSB, TS_TZQCAL_LSB,
      TS_CAACT_LSB, TS_CACOL_LSB, TS_CAPRE_LSB, TS_CAREF_LSB, TS_CAMR_LSB,
      TS_CAOTH_LSB, TS_RWIN_LSB};
  localparam int FIELD_WIDTH [NUM_FIELDS] = '{
      TS_TRCD_W, TS_TRAS_W, TS_TRC_W, TS_TRPPB_W, TS_TRPAB_W,
      TS_TRRD_W, TS_TFAW_W, TS_TPPD_W, TS_TCCDL_W, TS_TCCDS_W,
      TS_TCCDMW_W, TS_TRTW_W, TS_TWTRL_W, TS_TWTRS_W, TS_TRTP_W,
      TS_TWTP_W, TS_TRDAACT_W, TS_TWRAACT_W, TS_TMRW_W, TS_TMRD_W,
      TS_TRFCAB_W, TS_TRFCPB_W, TS_TPBR2PBR_W, TS_TPBR2ACT_W, TS_TXP_W,
      TS_TCKE_W, TS_TSR_W, TS_TXSR_W, TS_TZQLAT_W, TS_TZQCAL_W,
      TS_CAACT_W, TS_CACOL_W, TS_CAPRE_W, TS_CAREF_W, TS_CAMR_W,
      TS_CAOTH_W, TS_RWIN_W};

  // One directed rule: command b must follow command a by exactly spacing
  typedef struct {
    string name;
    int    field;
    int    spacing;
    bit    bank16;
    bit    faw;
    int    a_op;
    int    a_bank;
    bit    a_ap;
    int    b_op;
    int    b_bank;
  } directed_rule_t;

  function automatic bit is_bank_op(int op);
    return op == MDC_OP_ACT || op == MDC_OP_RD || op == MDC_OP_WR || op == MDC_OP_MWR ||
           op == MDC_OP_PRE || op == MDC_OP_REFPB;
  endfunction

  function automatic int field_max(int f);
    return (1 << FIELD_WIDTH[f]) - 1;
  endfunction

  // ==========================================================================
  // Rule model
  // ==========================================================================

  // Keeps the issue cycle of every command and answers legality from the
  // timing rules alone
  class timing_model;

    // ==========================================================================
    // Scoreboard state
    // ==========================================================================

    // Epoch 0 is the active set, epoch 1 the one before the last swap. Every
    // spacing uses the set that was active when the earlier command issued.
    int     set_value [2][NUM_FIELDS];
    bit     set_bank16 [2];
    bit     set_faw [2];
    longint last_issue [NUM_OPS][2][16][2];
    longint chan_issue [NUM_OPS][2];
    longint push_cycle [4];
    int     push_faw [4];
    bit     in_pd;
    bit     in_sr;
    longint need [NUM_OPS][16];
    bit     model_idle;

    longint cycle;
    int     issued [NUM_OPS];
    bit     bank_open [16];

    // ==========================================================================
    // Rule helpers
    // ==========================================================================

    function longint lmax(longint a, longint b);
      return (a > b) ? a : b;
    endfunction

    function longint last_any(int op, int bank, int e);
      return lmax(last_issue[op][0][bank][e], last_issue[op][1][bank][e]);
    endfunction

    function longint last_col_rd(int bank, int e, bit ap_only);
      return ap_only ? last_issue[MDC_OP_RD][1][bank][e] : last_any(MDC_OP_RD, bank, e);
    endfunction

    function longint last_col_wr(int bank, int e, bit ap_only);
      if (ap_only) return lmax(last_issue[MDC_OP_WR][1][bank][e], last_issue[MDC_OP_MWR][1][bank][e]);
      return lmax(last_any(MDC_OP_WR, bank, e), last_any(MDC_OP_MWR, bank, e));
    endfunction

    function int ca_value(int op, int e);
      int v;
      case (op)
        MDC_OP_ACT: v = set_value[e][F_CAACT];
        MDC_OP_RD, MDC_OP_WR, MDC_OP_MWR: v = set_value[e][F_CACOL];
        MDC_OP_PRE, MDC_OP_PREA: v = set_value[e][F_CAPRE];
        MDC_OP_REFAB, MDC_OP_REFPB: v = set_value[e][F_CAREF];
        MDC_OP_MRW, MDC_OP_MRR: v = set_value[e][F_CAMR];
        default: v = set_value[e][F_CAOTH];
      endcase
      return (v == 0) ? 1 : v;
    endfunction

    function bit same_group(int a, int b, int e);
      return !set_bank16[e] && (a / 4 == b / 4);
    endfunction

    function bit same_pair(int a, int b);
      return (a % 8) == (b % 8);
    endfunction

    // Earliest cycle at which command op to bank may issue
    function longint earliest(int op, int bank);
      longint r = NEVER;
      for (int e = 0; e < 2; e++) begin
        int t[NUM_FIELDS];
        longint mr_last;
        t = set_value[e];

        // Any command after any command
        for (int a = 1; a < NUM_OPS; a++) r = lmax(r, chan_issue[a][e] + ca_value(a, e));
        r = lmax(r, chan_issue[MDC_OP_REFAB][e] + t[F_TRFCAB]);
        r = lmax(r, chan_issue[MDC_OP_PDX][e] + t[F_TXP]);
        r = lmax(r, chan_issue[MDC_OP_SRX][e] + t[F_TXSR]);
        r = lmax(r, chan_issue[MDC_OP_ZQL][e] + t[F_TZQLAT]);
        mr_last = lmax(chan_issue[MDC_OP_MRW][e], chan_issue[MDC_OP_MRR][e]);
        if (op == MDC_OP_MRW || op == MDC_OP_MRR) r = lmax(r, mr_last + t[F_TMRW]);
        else r = lmax(r, mr_last + t[F_TMRD]);

        // Read bursts of two beats never meet, whatever RWIN is
        if (op == MDC_OP_RD || op == MDC_OP_MRR) begin
          r = lmax(r, lmax(chan_issue[MDC_OP_RD][e], chan_issue[MDC_OP_MRR][e]) +
                      lmax(t[F_RWIN] + 1, 2));
        end

        case (op)
          MDC_OP_ACT: begin
            for (int a = 0; a < 16; a++) begin
              if (a == bank) begin
                r = lmax(r, last_any(MDC_OP_ACT, a, e) + t[F_TRC]);
                r = lmax(r, last_any(MDC_OP_PRE, a, e) + t[F_TRPPB]);
                r = lmax(r, last_col_rd(a, e, 1) + t[F_TRDAACT]);
                r = lmax(r, last_col_wr(a, e, 1) + t[F_TWRAACT]);
              end else begin
                r = lmax(r, last_any(MDC_OP_ACT, a, e) + t[F_TRRD]);
              end
              if (same_pair(a, bank)) begin
                r = lmax(r, last_any(MDC_OP_REFPB, a, e) + t[F_TRFCPB]);
              end else begin
                r = lmax(r, last_any(MDC_OP_REFPB, a, e) + t[F_TPBR2ACT]);
                if (set_faw[e]) r = lmax(r, last_any(MDC_OP_REFPB, a, e) + t[F_TRRD]);
              end
            end
            r = lmax(r, chan_issue[MDC_OP_PREA][e] + t[F_TRPAB]);
          end
          MDC_OP_RD: begin
            r = lmax(r, last_any(MDC_OP_ACT, bank, e) + t[F_TRCD]);
            for (int a = 0; a < 16; a++) begin
              bit sg = same_group(a, bank, e);
              r = lmax(r, last_col_rd(a, e, 0) + (sg ? t[F_TCCDL] : t[F_TCCDS]));
              r = lmax(r, last_col_wr(a, e, 0) + (sg ? t[F_TWTRL] : t[F_TWTRS]));
            end
          end
          MDC_OP_WR, MDC_OP_MWR: begin
            r = lmax(r, last_any(MDC_OP_ACT, bank, e) + t[F_TRCD]);
            for (int a = 0; a < 16; a++) begin
              bit sg = same_group(a, bank, e);
              r = lmax(r, last_col_wr(a, e, 0) + (sg ? t[F_TCCDL] : t[F_TCCDS]));
              r = lmax(r, last_col_rd(a, e, 0) + t[F_TRTW]);
            end
            if (op == MDC_OP_MWR) r = lmax(r, last_col_wr(bank, e, 0) + t[F_TCCDMW]);
          end
          MDC_OP_PRE, MDC_OP_PREA: begin
            for (int a = 0; a < 16; a++) begin
              if (op == MDC_OP_PREA || a == bank) begin
                r = lmax(r, last_any(MDC_OP_ACT, a, e) + t[F_TRAS]);
                r = lmax(r, last_col_rd(a, e, 0) + t[F_TRTP]);
                r = lmax(r, last_col_rd(a, e, 1) + t[F_TRDAACT]);
                r = lmax(r, last_col_wr(a, e, 0) + t[F_TWTP]);
                r = lmax(r, last_col_wr(a, e, 1) + t[F_TWRAACT]);
              end
            end
            r = lmax(r, chan_issue[MDC_OP_PRE][e] + t[F_TPPD]);
            r = lmax(r, chan_issue[MDC_OP_PREA][e] + t[F_TPPD]);
          end
          MDC_OP_REFPB: begin
            for (int a = 0; a < 16; a++) begin
              if (same_pair(a, bank)) begin
                r = lmax(r, last_any(MDC_OP_PRE, a, e) + t[F_TRPPB]);
                r = lmax(r, last_col_rd(a, e, 1) + t[F_TRDAACT]);
                r = lmax(r, last_col_wr(a, e, 1) + t[F_TWRAACT]);
              end else if (set_faw[e]) begin
                r = lmax(r, last_any(MDC_OP_REFPB, a, e) + t[F_TRRD]);
                r = lmax(r, last_any(MDC_OP_ACT, a, e) + t[F_TRRD]);
              end
            end
            r = lmax(r, chan_issue[MDC_OP_PREA][e] + t[F_TRPAB]);
            r = lmax(r, chan_issue[MDC_OP_REFPB][e] + t[F_TPBR2PBR]);
          end
          MDC_OP_REFAB: begin
            r = lmax(r, chan_issue[MDC_OP_PRE][e] + t[F_TRPPB]);
            r = lmax(r, chan_issue[MDC_OP_PREA][e] + t[F_TRPAB]);
            for (int a = 0; a < 16; a++) begin
              r = lmax(r, last_col_rd(a, e, 1) + t[F_TRDAACT]);
              r = lmax(r, last_col_wr(a, e, 1) + t[F_TWRAACT]);
            end
            r = lmax(r, chan_issue[MDC_OP_REFPB][e] + t[F_TRFCPB]);
          end
          MDC_OP_SRE: begin
            r = lmax(r, chan_issue[MDC_OP_PRE][e] + t[F_TRPPB]);
            r = lmax(r, chan_issue[MDC_OP_PREA][e] + t[F_TRPAB]);
            for (int a = 0; a < 16; a++) begin
              r = lmax(r, last_col_rd(a, e, 1) + t[F_TRDAACT]);
              r = lmax(r, last_col_wr(a, e, 1) + t[F_TWRAACT]);
            end
          end
          MDC_OP_MRW: begin
            r = lmax(r, chan_issue[MDC_OP_PRE][e] + t[F_TRPPB]);
            r = lmax(r, chan_issue[MDC_OP_PREA][e] + t[F_TRPAB]);
          end
          MDC_OP_PDX: r = lmax(r, chan_issue[MDC_OP_PDE][e] + t[F_TCKE]);
          MDC_OP_SRX: r = lmax(r, chan_issue[MDC_OP_SRE][e] + t[F_TSR]);
          MDC_OP_ZQL: r = lmax(r, chan_issue[MDC_OP_ZQS][e] + t[F_TZQCAL]);
          default: ;
        endcase
      end

      // Four-activate window, counted against the fourth most recent
      if (op == MDC_OP_ACT || (op == MDC_OP_REFPB && set_faw[0])) begin
        r = lmax(r, push_cycle[3] + push_faw[3]);
      end
      return r;
    endfunction

    function bit state_allows(int op);
      if (in_pd) return op == MDC_OP_PDX;
      if (in_sr) return op == MDC_OP_SRX;
      return op != MDC_OP_PDX && op != MDC_OP_SRX;
    endfunction

    // Legal in the next cycle, commands up to this cycle counted
    function bit legal_next(int op, int bank);
      return state_allows(op) && (cycle + 1 >= need[op][bank]);
    endfunction

    function void refresh_need();
      longint latest = NEVER;
      for (int op = 1; op < NUM_OPS; op++) begin
        for (int b = 0; b < 16; b++) begin
          if (is_bank_op(op) || b == 0) need[op][b] = earliest(op, b);
          else need[op][b] = need[op][0];
          latest = lmax(latest, need[op][b]);
        end
      end
      for (int i = 0; i < 4; i++) latest = lmax(latest, push_cycle[i] + push_faw[i]);
      model_idle = (latest <= cycle);
    endfunction

    function void record(int op, int bank, bit ap);
      bit col = (op == MDC_OP_RD || op == MDC_OP_WR || op == MDC_OP_MWR);
      bit use_ap = col && ap;
      last_issue[op][use_ap][bank][0] = cycle;
      chan_issue[op][0] = cycle;
      issued[op]++;
      if (op == MDC_OP_ACT || (op == MDC_OP_REFPB && set_faw[0])) begin
        for (int i = 3; i > 0; i--) begin
          push_cycle[i] = push_cycle[i-1];
          push_faw[i]   = push_faw[i-1];
        end
        push_cycle[0] = cycle;
        push_faw[0]   = set_value[0][F_TFAW];
      end
      if (op == MDC_OP_PDE) in_pd = 1'b1;
      if (op == MDC_OP_PDX) in_pd = 1'b0;
      if (op == MDC_OP_SRE) in_sr = 1'b1;
      if (op == MDC_OP_SRX) in_sr = 1'b0;
      if (op == MDC_OP_ACT) bank_open[bank] = 1'b1;
      if (op == MDC_OP_PRE || (col && ap)) bank_open[bank] = 1'b0;
      if (op == MDC_OP_PREA) foreach (bank_open[b]) bank_open[b] = 1'b0;
    endfunction

    function void new_epoch(int values[NUM_FIELDS], bit bank16, bit faw);
      set_value[1]  = set_value[0];
      set_bank16[1] = set_bank16[0];
      set_faw[1]    = set_faw[0];
      set_value[0]  = values;
      set_bank16[0] = bank16;
      set_faw[0]    = faw;
      for (int op = 0; op < NUM_OPS; op++) begin
        chan_issue[op][1] = chan_issue[op][0];
        chan_issue[op][0] = NEVER;
        for (int ap = 0; ap < 2; ap++) begin
          for (int b = 0; b < 16; b++) begin
            last_issue[op][ap][b][1] = last_issue[op][ap][b][0];
            last_issue[op][ap][b][0] = NEVER;
          end
        end
      end
    endfunction


    function new();
      foreach (last_issue[op, ap, b, e]) last_issue[op][ap][b][e] = NEVER;
      foreach (chan_issue[op, e]) chan_issue[op][e] = NEVER;
      foreach (push_cycle[i]) begin
        push_cycle[i] = NEVER;
        push_faw[i]   = 0;
      end
      cycle = 0;
    endfunction

  endclass

endpackage
