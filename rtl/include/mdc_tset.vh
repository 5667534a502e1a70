// ============================================================================
// mdc_tset.vh : timing-set word layout and field positions
// ============================================================================

// Every including module uses only part of the constant set.
/* verilator lint_off UNUSEDPARAM */
// ----------------------------------------------------------------------------
// Set geometry
// ----------------------------------------------------------------------------
// A set is 32 words. Words 0 to 15 hold timing values and travel as one
// packed bus (TSET_W bits, word w at bits 32*w+31 : 32*w). Words 16 to 31
// hold the mode-register table, which only the sequencer reads.
localparam TSET_WORDS         = 32;
localparam TSET_TIMING_WORDS  = 16;
localparam TSET_W             = 512;
localparam TSET_MR_ENTRIES    = 16;
localparam TSET_MR_IDX_W      = 4;

// ----------------------------------------------------------------------------
// Word indices
// ----------------------------------------------------------------------------
localparam TS_ROW0_WORD       = 0;
localparam TS_ROW1_WORD       = 1;
localparam TS_COL0_WORD       = 2;
localparam TS_COL1_WORD       = 3;
localparam TS_AP_WORD         = 4;
localparam TS_REF0_WORD       = 5;
localparam TS_REF1_WORD       = 6;
localparam TS_PWR0_WORD       = 7;
localparam TS_PWR1_WORD       = 8;
localparam TS_ZQ_WORD         = 9;
localparam TS_DATA_WORD       = 10;
localparam TS_CA_WORD         = 11;
localparam TS_REFI0_WORD      = 12;
localparam TS_REFI1_WORD      = 13;
localparam TS_RSVD_WORD       = 14;
localparam TS_MRCNT_WORD      = 15;
localparam TS_MR_WORD         = 16;

// ----------------------------------------------------------------------------
// Field positions in the packed bus (LSB, width)
// ----------------------------------------------------------------------------
// Row commands
localparam TS_TRCD_LSB        = 32*0 + 0;   localparam TS_TRCD_W      = 8;
localparam TS_TRAS_LSB        = 32*0 + 8;   localparam TS_TRAS_W      = 8;
localparam TS_TRC_LSB         = 32*0 + 16;  localparam TS_TRC_W       = 8;
localparam TS_TRPPB_LSB       = 32*0 + 24;  localparam TS_TRPPB_W     = 8;
localparam TS_TRPAB_LSB       = 32*1 + 0;   localparam TS_TRPAB_W     = 8;
localparam TS_TRRD_LSB        = 32*1 + 8;   localparam TS_TRRD_W      = 8;
localparam TS_TFAW_LSB        = 32*1 + 16;  localparam TS_TFAW_W      = 8;
localparam TS_TPPD_LSB        = 32*1 + 24;  localparam TS_TPPD_W      = 8;

// Column commands
localparam TS_TCCDL_LSB       = 32*2 + 0;   localparam TS_TCCDL_W     = 8;
localparam TS_TCCDS_LSB       = 32*2 + 8;   localparam TS_TCCDS_W     = 8;
localparam TS_TCCDMW_LSB      = 32*2 + 16;  localparam TS_TCCDMW_W    = 8;
localparam TS_TRTW_LSB        = 32*2 + 24;  localparam TS_TRTW_W      = 8;
localparam TS_TWTRL_LSB       = 32*3 + 0;   localparam TS_TWTRL_W     = 8;
localparam TS_TWTRS_LSB       = 32*3 + 8;   localparam TS_TWTRS_W     = 8;
localparam TS_TRTP_LSB        = 32*3 + 16;  localparam TS_TRTP_W      = 8;
localparam TS_TWTP_LSB        = 32*3 + 24;  localparam TS_TWTP_W      = 8;

// Auto-precharge and mode registers
localparam TS_TRDAACT_LSB     = 32*4 + 0;   localparam TS_TRDAACT_W   = 8;
localparam TS_TWRAACT_LSB     = 32*4 + 8;   localparam TS_TWRAACT_W   = 8;
localparam TS_TMRW_LSB        = 32*4 + 16;  localparam TS_TMRW_W      = 8;
localparam TS_TMRD_LSB        = 32*4 + 24;  localparam TS_TMRD_W      = 8;

// Refresh
localparam TS_TRFCAB_LSB      = 32*5 + 0;   localparam TS_TRFCAB_W    = 12;
localparam TS_TRFCPB_LSB      = 32*5 + 16;  localparam TS_TRFCPB_W    = 12;
localparam TS_TPBR2PBR_LSB    = 32*6 + 0;   localparam TS_TPBR2PBR_W  = 8;
localparam TS_TPBR2ACT_LSB    = 32*6 + 8;   localparam TS_TPBR2ACT_W  = 8;

// Power states
localparam TS_TXP_LSB         = 32*7 + 0;   localparam TS_TXP_W       = 8;
localparam TS_TCKE_LSB        = 32*7 + 8;   localparam TS_TCKE_W      = 8;
localparam TS_TSR_LSB         = 32*7 + 16;  localparam TS_TSR_W       = 8;
localparam TS_TXSR_LSB        = 32*8 + 0;   localparam TS_TXSR_W      = 12;
localparam TS_TZQLAT_LSB      = 32*8 + 16;  localparam TS_TZQLAT_W    = 8;

// Calibration and set-point change
localparam TS_TZQCAL_LSB      = 32*9 + 0;   localparam TS_TZQCAL_W    = 12;
localparam TS_TFC_LSB         = 32*9 + 16;  localparam TS_TFC_W       = 12;

// Data path
localparam TS_WDLY_LSB        = 32*10 + 0;  localparam TS_WDLY_W      = 6;
localparam TS_RDLY_LSB        = 32*10 + 8;  localparam TS_RDLY_W      = 6;
localparam TS_RWIN_LSB        = 32*10 + 16; localparam TS_RWIN_W      = 4;

// CA occupancy per opcode class, in cycles
localparam TS_CAACT_LSB       = 32*11 + 0;  localparam TS_CAACT_W     = 2;
localparam TS_CACOL_LSB       = 32*11 + 2;  localparam TS_CACOL_W     = 2;
localparam TS_CAPRE_LSB       = 32*11 + 4;  localparam TS_CAPRE_W     = 2;
localparam TS_CAREF_LSB       = 32*11 + 6;  localparam TS_CAREF_W     = 2;
localparam TS_CAMR_LSB        = 32*11 + 8;  localparam TS_CAMR_W      = 2;
localparam TS_CAOTH_LSB       = 32*11 + 10; localparam TS_CAOTH_W     = 2;

// Refresh interval
localparam TS_TICK_LSB        = 32*12 + 0;  localparam TS_TICK_W      = 12;
localparam TS_REFIAB_LSB      = 32*12 + 16; localparam TS_REFIAB_W    = 12;
localparam TS_REFIPB_LSB      = 32*13 + 0;  localparam TS_REFIPB_W    = 12;

// Mode-register table
localparam TS_MRCNT_LSB       = 32*15 + 0;  localparam TS_MRCNT_W     = 5;
localparam TS_MR_OP_LSB       = 0;          localparam TS_MR_OP_W     = 8;
localparam TS_MR_ADDR_LSB     = 8;          localparam TS_MR_ADDR_W   = 8;

// Smallest write-data delay the PHY interface unit supports
localparam TS_WDLY_MIN        = 4;

/* verilator lint_on UNUSEDPARAM */
