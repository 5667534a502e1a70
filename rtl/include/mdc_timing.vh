// ============================================================================
// mdc_timing.vh : derived spacing table of the timing engine
// ============================================================================

// Every including module reads only part of the table.
/* verilator lint_off UNUSEDPARAM */
// ----------------------------------------------------------------------------
// Table entries
// ----------------------------------------------------------------------------
// Each entry is a load value (the spacing minus one, clamped to the counter
// range) and a long flag (the spacing exceeds one cycle). Composite entries
// hold the larger of two spacings. RD_GAP is the read spacing of RD and MRR,
// at least two cycles so that the two-beat bursts never meet, and its long
// flag is always set.
localparam TM_TRCD       = 0;
localparam TM_TRAS       = 1;
localparam TM_TRC        = 2;
localparam TM_TRPPB      = 3;
localparam TM_TRPAB      = 4;
localparam TM_TRRD       = 5;
localparam TM_TFAW       = 6;
localparam TM_TPPD       = 7;
localparam TM_TCCDL      = 8;
localparam TM_TCCDS      = 9;
localparam TM_TCCDMW     = 10;
localparam TM_TRTW       = 11;
localparam TM_TWTRL      = 12;
localparam TM_TWTRS      = 13;
localparam TM_TRTP       = 14;
localparam TM_TWTP       = 15;
localparam TM_RDA_PRE    = 16;
localparam TM_WRA_PRE    = 17;
localparam TM_TRDAACT    = 18;
localparam TM_TWRAACT    = 19;
localparam TM_TMRW       = 20;
localparam TM_TMRD       = 21;
localparam TM_TRFCPB     = 22;
localparam TM_TPBR2PBR   = 23;
localparam TM_FAR_ACT    = 24;
localparam TM_FAR_REFPB  = 25;
localparam TM_TCKE       = 26;
localparam TM_TSR        = 27;
localparam TM_TZQCAL     = 28;
localparam TM_CAACT      = 29;
localparam TM_CACOL      = 30;
localparam TM_CAPRE      = 31;
localparam TM_CAREF      = 32;
localparam TM_CAMR       = 33;
localparam TM_CAOTH      = 34;
localparam TM_REFAB_ALL  = 35;
localparam TM_PDX_ALL    = 36;
localparam TM_SRX_ALL    = 37;
localparam TM_ZQL_ALL    = 38;
localparam TM_RD_GAP     = 39;
localparam TM_NUM_LOADS  = 40;

// ----------------------------------------------------------------------------
// Channel counters
// ----------------------------------------------------------------------------
localparam TM_CH_ALL     = 0;
localparam TM_CH_NONMR   = 1;
localparam TM_CH_MR      = 2;
localparam TM_CH_REFAB   = 3;
localparam TM_CH_SRE     = 4;
localparam TM_CH_PDX     = 5;
localparam TM_CH_SRX     = 6;
localparam TM_CH_ZQL     = 7;
localparam TM_CH_MRW     = 8;
localparam TM_CH_READ    = 9;
localparam TM_NUM_CHAN   = 10;

// ----------------------------------------------------------------------------
// Slot classes
// ----------------------------------------------------------------------------
// One-hot decode of the slot command. WR covers MWR and MR covers MRW and
// MRR. RDA and WRA are the auto-precharge forms, and PUSH is an activate for
// the four-activate window (ACT, or REFPB when it counts as one).
localparam SC_ACT        = 0;
localparam SC_RD         = 1;
localparam SC_WR         = 2;
localparam SC_PRE        = 3;
localparam SC_PREA       = 4;
localparam SC_REFAB      = 5;
localparam SC_REFPB      = 6;
localparam SC_MR         = 7;
localparam SC_PDE        = 8;
localparam SC_PDX        = 9;
localparam SC_SRE        = 10;
localparam SC_SRX        = 11;
localparam SC_ZQS        = 12;
localparam SC_ZQL        = 13;
localparam SC_RDA        = 14;
localparam SC_WRA        = 15;
localparam SC_PUSH       = 16;
localparam SC_NUM        = 17;

// The slot register carries every class below PUSH in one-hot form
localparam SC_SLOT_NUM   = 16;

// ----------------------------------------------------------------------------
// Bank-group slot terms
// ----------------------------------------------------------------------------
// Formed once per bank group from its own slot copy and read by its four
// banks. An OK term is the share of a legality output that does not depend on
// the bank. The other terms are slot masks that apply when the slot bank is
// the bank itself (SAME), any other bank (OTHER), a bank of its refresh pair
// (PAIR) or a bank outside that pair (FAR).
localparam TG_ACT_OK     = 0;
localparam TG_ACT_SAME   = 1;
localparam TG_ACT_OTHER  = 2;
localparam TG_ACT_PAIR   = 3;
localparam TG_ACT_FAR    = 4;
localparam TG_RD_OK      = 5;
localparam TG_WR_OK      = 6;
localparam TG_COL_SAME   = 7;
localparam TG_MWR_SAME   = 8;
localparam TG_PRE_OK     = 9;
localparam TG_PRE_SAME   = 10;
localparam TG_NUM        = 11;

// Bank counter loads of a bank group, selected in each bank by the same
// position of the slot bank
localparam TG_LD_ACT_SAME  = 0;
localparam TG_LD_ACT_PAIR  = 1;
localparam TG_LD_ACT_FAR   = 2;
localparam TG_LD_PRE_SAME  = 3;
localparam TG_LD_PRE_OTHER = 4;
localparam TG_LD_COL_SAME  = 5;
localparam TG_LD_MWR_SAME  = 6;
localparam TG_LD_NUM       = 7;
/* verilator lint_on UNUSEDPARAM */
