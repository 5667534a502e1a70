// ============================================================================
// mdc_timing_set.svh : timing-set values as programmed by a test
// ============================================================================

class mdc_timing_set;

  // --------------------------------------------------------------------------
  // Fields, in controller cycles of the set point
  // --------------------------------------------------------------------------
  int unsigned        trcd;
  int unsigned        tras;
  int unsigned        trc;
  int unsigned        trppb;
  int unsigned        trpab;
  int unsigned        trrd;
  int unsigned        tfaw;
  int unsigned        tppd;
  int unsigned        tccdl;
  int unsigned        tccds;
  int unsigned        tccdmw;
  int unsigned        trtw;
  int unsigned        twtrl;
  int unsigned        twtrs;
  int unsigned        trtp;
  int unsigned        twtp;
  int unsigned        trdaact;
  int unsigned        twraact;
  int unsigned        tmrw;
  int unsigned        tmrd;
  int unsigned        trfcab;
  int unsigned        trfcpb;
  int unsigned        tpbr2pbr;
  int unsigned        tpbr2act;
  int unsigned        txp;
  int unsigned        tcke;
  int unsigned        tsr;
  int unsigned        txsr;
  int unsigned        tzqlat;
  int unsigned        tzqcal;
  int unsigned        tfc;
  int unsigned        wdly;
  int unsigned        rdly;
  int unsigned        rwin;
  int unsigned        ca_act;
  int unsigned        ca_col;
  int unsigned        ca_pre;
  int unsigned        ca_ref;
  int unsigned        ca_mr;
  int unsigned        ca_oth;
  int unsigned        tick;
  int unsigned        refiab;
  int unsigned        refipb;

  // Mode-register table
  int unsigned        mr_count;
  bit          [ 7:0] mr_addr   [TSET_MR_ENTRIES];
  bit          [ 7:0] mr_op     [TSET_MR_ENTRIES];

  // Clock period the values were derived for (not part of the set)
  int unsigned        period_ps;

  // Register image
  bit          [31:0] words     [     TSET_WORDS];

  // --------------------------------------------------------------------------
  // Derived spacings
  // --------------------------------------------------------------------------
  // Two of RD and MRR are at least RWIN+1 cycles apart, and never less than
  // two, because a burst holds phy_rd_data for two cycles. At RWIN 0 the
  // window alone would let the bursts of adjacent commands share a cycle.
  function int unsigned read_spacing();
    return (rwin + 1 > 2) ? rwin + 1 : 2;
  endfunction

  // --------------------------------------------------------------------------
  // Copy
  // --------------------------------------------------------------------------
  function mdc_timing_set copy();
    mdc_timing_set c = new();
    pack();
    c.words = words;
    c.unpack();
    c.period_ps = period_ps;
    return c;
  endfunction

  // --------------------------------------------------------------------------
  // Packing into the 32 register words
  // --------------------------------------------------------------------------
  // Every field lies within one word.
  function void put(int lsb, int width, int unsigned value, string field);
    bit [31:0] mask = (width >= 32) ? '1 : ((32'd1 << width) - 1);
    if (value > mask) $fatal(1, "timing set field %s value %0d does not fit %0d bits", field, value, width);
    words[lsb/32] = (words[lsb/32] & ~(mask << (lsb % 32))) | ((value & mask) << (lsb % 32));
  endfunction

  function int unsigned get(int lsb, int width);
    bit [31:0] mask = (width >= 32) ? '1 : ((32'd1 << width) - 1);
    return (words[lsb/32] >> (lsb % 32)) & mask;
  endfunction

  function void pack();
    foreach (words[i]) words[i] = '0;
    put(TS_TRCD_LSB, TS_TRCD_W, trcd, "tRCD");
    put(TS_TRAS_LSB, TS_TRAS_W, tras, "tRAS");
    put(TS_TRC_LSB, TS_TRC_W, trc, "tRC");
    put(TS_TRPPB_LSB, TS_TRPPB_W, trppb, "tRPpb");
    put(TS_TRPAB_LSB, TS_TRPAB_W, trpab, "tRPab");
    put(TS_TRRD_LSB, TS_TRRD_W, trrd, "tRRD");
    put(TS_TFAW_LSB, TS_TFAW_W, tfaw, "tFAW");
    put(TS_TPPD_LSB, TS_TPPD_W, tppd, "tPPD");
    put(TS_TCCDL_LSB, TS_TCCDL_W, tccdl, "tCCD_L");
    put(TS_TCCDS_LSB, TS_TCCDS_W, tccds, "tCCD_S");
    put(TS_TCCDMW_LSB, TS_TCCDMW_W, tccdmw, "tCCDMW");
    put(TS_TRTW_LSB, TS_TRTW_W, trtw, "tRTW");
    put(TS_TWTRL_LSB, TS_TWTRL_W, twtrl, "tWTR_L");
    put(TS_TWTRS_LSB, TS_TWTRS_W, twtrs, "tWTR_S");
    put(TS_TRTP_LSB, TS_TRTP_W, trtp, "tRTP");
    put(TS_TWTP_LSB, TS_TWTP_W, twtp, "tWTP");
    put(TS_TRDAACT_LSB, TS_TRDAACT_W, trdaact, "tRDA_ACT");
    put(TS_TWRAACT_LSB, TS_TWRAACT_W, twraact, "tWRA_ACT");
    put(TS_TMRW_LSB, TS_TMRW_W, tmrw, "tMRW");
    put(TS_TMRD_LSB, TS_TMRD_W, tmrd, "tMRD");
    put(TS_TRFCAB_LSB, TS_TRFCAB_W, trfcab, "tRFCab");
    put(TS_TRFCPB_LSB, TS_TRFCPB_W, trfcpb, "tRFCpb");
    put(TS_TPBR2PBR_LSB, TS_TPBR2PBR_W, tpbr2pbr, "tpbR2pbR");
    put(TS_TPBR2ACT_LSB, TS_TPBR2ACT_W, tpbr2act, "tpbR2act");
    put(TS_TXP_LSB, TS_TXP_W, txp, "tXP");
    put(TS_TCKE_LSB, TS_TCKE_W, tcke, "tCKE");
    put(TS_TSR_LSB, TS_TSR_W, tsr, "tSR");
    put(TS_TXSR_LSB, TS_TXSR_W, txsr, "tXSR");
    put(TS_TZQLAT_LSB, TS_TZQLAT_W, tzqlat, "tZQLAT");
    put(TS_TZQCAL_LSB, TS_TZQCAL_W, tzqcal, "tZQCAL");
    put(TS_TFC_LSB, TS_TFC_W, tfc, "tFC");
    put(TS_WDLY_LSB, TS_WDLY_W, wdly, "WDLY");
    put(TS_RDLY_LSB, TS_RDLY_W, rdly, "RDLY");
    put(TS_RWIN_LSB, TS_RWIN_W, rwin, "RWIN");
    put(TS_CAACT_LSB, TS_CAACT_W, ca_act, "CA_ACT");
    put(TS_CACOL_LSB, TS_CACOL_W, ca_col, "CA_COL");
    put(TS_CAPRE_LSB, TS_CAPRE_W, ca_pre, "CA_PRE");
    put(TS_CAREF_LSB, TS_CAREF_W, ca_ref, "CA_REF");
    put(TS_CAMR_LSB, TS_CAMR_W, ca_mr, "CA_MR");
    put(TS_CAOTH_LSB, TS_CAOTH_W, ca_oth, "CA_OTH");
    put(TS_TICK_LSB, TS_TICK_W, tick, "TICK");
    put(TS_REFIAB_LSB, TS_REFIAB_W, refiab, "REFIAB");
    put(TS_REFIPB_LSB, TS_REFIPB_W, refipb, "REFIPB");
    put(TS_MRCNT_LSB, TS_MRCNT_W, mr_count, "MR_COUNT");
    for (int i = 0; i < TSET_MR_ENTRIES; i++) words[TS_MR_WORD+i] = {16'd0, mr_addr[i], mr_op[i]};
  endfunction

  function void unpack();
    trcd     = get(TS_TRCD_LSB, TS_TRCD_W);
    tras     = get(TS_TRAS_LSB, TS_TRAS_W);
    trc      = get(TS_TRC_LSB, TS_TRC_W);
    trppb    = get(TS_TRPPB_LSB, TS_TRPPB_W);
    trpab    = get(TS_TRPAB_LSB, TS_TRPAB_W);
    trrd     = get(TS_TRRD_LSB, TS_TRRD_W);
    tfaw     = get(TS_TFAW_LSB, TS_TFAW_W);
    tppd     = get(TS_TPPD_LSB, TS_TPPD_W);
    tccdl    = get(TS_TCCDL_LSB, TS_TCCDL_W);
    tccds    = get(TS_TCCDS_LSB, TS_TCCDS_W);
    tccdmw   = get(TS_TCCDMW_LSB, TS_TCCDMW_W);
    trtw     = get(TS_TRTW_LSB, TS_TRTW_W);
    twtrl    = get(TS_TWTRL_LSB, TS_TWTRL_W);
    twtrs    = get(TS_TWTRS_LSB, TS_TWTRS_W);
    trtp     = get(TS_TRTP_LSB, TS_TRTP_W);
    twtp     = get(TS_TWTP_LSB, TS_TWTP_W);
    trdaact  = get(TS_TRDAACT_LSB, TS_TRDAACT_W);
    twraact  = get(TS_TWRAACT_LSB, TS_TWRAACT_W);
    tmrw     = get(TS_TMRW_LSB, TS_TMRW_W);
    tmrd     = get(TS_TMRD_LSB, TS_TMRD_W);
    trfcab   = get(TS_TRFCAB_LSB, TS_TRFCAB_W);
    trfcpb   = get(TS_TRFCPB_LSB, TS_TRFCPB_W);
    tpbr2pbr = get(TS_TPBR2PBR_LSB, TS_TPBR2PBR_W);
    tpbr2act = get(TS_TPBR2ACT_LSB, TS_TPBR2ACT_W);
    txp      = get(TS_TXP_LSB, TS_TXP_W);
    tcke     = get(TS_TCKE_LSB, TS_TCKE_W);
    tsr      = get(TS_TSR_LSB, TS_TSR_W);
    txsr     = get(TS_TXSR_LSB, TS_TXSR_W);
    tzqlat   = get(TS_TZQLAT_LSB, TS_TZQLAT_W);
    tzqcal   = get(TS_TZQCAL_LSB, TS_TZQCAL_W);
    tfc      = get(TS_TFC_LSB, TS_TFC_W);
    wdly     = get(TS_WDLY_LSB, TS_WDLY_W);
    rdly     = get(TS_RDLY_LSB, TS_RDLY_W);
    rwin     = get(TS_RWIN_LSB, TS_RWIN_W);
    ca_act   = get(TS_CAACT_LSB, TS_CAACT_W);
    ca_col   = get(TS_CACOL_LSB, TS_CACOL_W);
    ca_pre   = get(TS_CAPRE_LSB, TS_CAPRE_W);
    ca_ref   = get(TS_CAREF_LSB, TS_CAREF_W);
    ca_mr    = get(TS_CAMR_LSB, TS_CAMR_W);
    ca_oth   = get(TS_CAOTH_LSB, TS_CAOTH_W);
    tick     = get(TS_TICK_LSB, TS_TICK_W);
    refiab   = get(TS_REFIAB_LSB, TS_REFIAB_W);
    refipb   = get(TS_REFIPB_LSB, TS_REFIPB_W);
    mr_count = get(TS_MRCNT_LSB, TS_MRCNT_W);
    for (int i = 0; i < TSET_MR_ENTRIES; i++) begin
      mr_addr[i] = words[TS_MR_WORD+i][15:8];
      mr_op[i]   = words[TS_MR_WORD+i][7:0];
    end
  endfunction

  // --------------------------------------------------------------------------
  // LPDDR5-like values for a clock period
  // --------------------------------------------------------------------------
  static function int unsigned cycles(int unsigned ps, int unsigned period, int unsigned min_cycles);
    int unsigned n = (ps + period - 1) / period;
    return (n < min_cycles) ? min_cycles : n;
  endfunction

  // The mode-register table holds fixed placeholder operands per set point
  // index, so a test can tell which table reached which device FSP.
  static function mdc_timing_set lpddr5_like(int unsigned period, int unsigned index);
    mdc_timing_set s = new();
    s.period_ps = period;
    s.trcd      = cycles(18000, period, 2);
    s.tras      = cycles(42000, period, 3);
    s.trppb     = cycles(18000, period, 2);
    s.trpab     = cycles(21000, period, 2);
    s.trc       = s.tras + s.trppb;
    s.trrd      = cycles(5000, period, 2);
    s.tfaw      = cycles(20000, period, 4);
    s.tppd      = 2;
    s.tccdl     = 4;
    s.tccds     = 2;
    s.tccdmw    = 8;
    s.wdly      = cycles(8000, period, TS_WDLY_MIN);
    s.rdly      = cycles(16000, period, 6);
    s.rwin      = 3;
    s.trtw      = s.rdly + 4 - s.wdly;
    if (s.trtw < 2) s.trtw = 2;
    s.twtrl      = s.wdly + 2 + cycles(10000, period, 2);
    s.twtrs      = s.wdly + 2 + cycles(6250, period, 2);
    s.trtp       = cycles(7500, period, 2);
    s.twtp       = s.wdly + 2 + cycles(34000, period, 3);
    s.trdaact    = s.trtp + s.trppb;
    s.twraact    = s.twtp + s.trppb;
    s.tmrw       = cycles(10000, period, 5);
    s.tmrd       = cycles(14000, period, 5);
    s.trfcab     = cycles(280000, period, 2);
    s.trfcpb     = cycles(140000, period, 2);
    s.tpbr2pbr   = cycles(90000, period, 2);
    s.tpbr2act   = cycles(7500, period, 2);
    s.txp        = cycles(7500, period, 3);
    s.tcke       = cycles(7500, period, 3);
    s.tsr        = cycles(15000, period, 2);
    s.txsr       = cycles(287500, period, 2);
    s.tzqlat     = cycles(30000, period, 4);
    s.tzqcal     = cycles(1000000, period, 2);
    s.tfc        = cycles(250000, period, 2);
    s.ca_act     = 2;
    s.ca_col     = 1;
    s.ca_pre     = 1;
    s.ca_ref     = 1;
    s.ca_mr      = 2;
    s.ca_oth     = 1;
    s.tick       = cycles(50000, period, 1);
    s.refiab     = 78;
    s.refipb     = 9;
    s.mr_count   = 4;
    s.mr_addr[0] = 8'd1;
    s.mr_op[0]   = 8'h10 + 8'(index);
    s.mr_addr[1] = 8'd2;
    s.mr_op[1]   = 8'h20 + 8'(index);
    s.mr_addr[2] = 8'd3;
    s.mr_op[2]   = 8'h30 + 8'(index);
    s.mr_addr[3] = 8'd11;
    s.mr_op[3]   = 8'h40 + 8'(index);
    return s;
  endfunction

endclass
