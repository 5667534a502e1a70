// ============================================================================
// mdc_regmap.vh : register offsets and field positions
// ============================================================================

// Every including module uses only part of the constant set.
/* verilator lint_off UNUSEDPARAM */
// ----------------------------------------------------------------------------
// Global registers
// ----------------------------------------------------------------------------
localparam [11:0] REG_ID          = 12'h000;
localparam [11:0] REG_CTRL        = 12'h004;
localparam [11:0] REG_STATUS      = 12'h008;
localparam [11:0] REG_FSP_SWITCH  = 12'h00C;
localparam [11:0] REG_COMMIT      = 12'h010;
localparam [11:0] REG_IRQ_STATUS  = 12'h014;
localparam [11:0] REG_IRQ_ENABLE  = 12'h018;
localparam [11:0] REG_CNT_CTRL    = 12'h01C;
localparam [11:0] REG_AMAP0       = 12'h020;
localparam [11:0] REG_AMAP1       = 12'h024;
localparam [11:0] REG_AMAP_XOR01  = 12'h028;
localparam [11:0] REG_AMAP_XOR23  = 12'h02C;
localparam [11:0] REG_TXQ_CFG     = 12'h030;
localparam [11:0] REG_SCHED0      = 12'h034;
localparam [11:0] REG_SCHED1      = 12'h038;
localparam [11:0] REG_PHY_CFG     = 12'h03C;
localparam [11:0] REG_REF0        = 12'h040;
localparam [11:0] REG_REF1        = 12'h044;
localparam [11:0] REG_REF_RATE    = 12'h048;
localparam [11:0] REG_PWR0        = 12'h04C;
localparam [11:0] REG_PWR1        = 12'h050;
localparam [11:0] REG_CAL0        = 12'h054;
localparam [11:0] REG_CAL1        = 12'h058;
localparam [11:0] REG_MAINT_WIN   = 12'h05C;
localparam [11:0] REG_TEMP_STATUS = 12'h060;
localparam [11:0] REG_SWITCH_CYC  = 12'h064;
localparam [11:0] REG_QOS_P0      = 12'h080;
localparam [11:0] REG_QOS_P1      = 12'h084;
localparam [11:0] REG_QOS_P2      = 12'h088;
localparam [11:0] REG_QOS_P3      = 12'h08C;

// Event counters, one block per channel
localparam [11:0] REG_CNT_BASE    = 12'h100;
localparam [11:0] REG_CNT_STRIDE  = 12'h040;
localparam [11:0] CNT_RD          = 12'h000;
localparam [11:0] CNT_WR          = 12'h004;
localparam [11:0] CNT_ACT         = 12'h008;
localparam [11:0] CNT_PRE         = 12'h00C;
localparam [11:0] CNT_REF         = 12'h010;
localparam [11:0] CNT_TURN        = 12'h014;
localparam [11:0] CNT_OOS         = 12'h018;
localparam [11:0] CNT_MWR         = 12'h01C;
localparam CNT_NUM                = 8;

// Timing sets, shadow (read-write) and committed (read-only)
localparam [11:0] REG_TSET_SHADOW = 12'h400;
localparam [11:0] REG_TSET_COMMIT = 12'h600;
localparam [11:0] REG_TSET_STRIDE = 12'h080;

localparam [31:0] MDC_ID_VALUE    = 32'h4D44_4301;

// ----------------------------------------------------------------------------
// CTRL
// ----------------------------------------------------------------------------
localparam CTRL_INIT_START        = 0;
localparam CTRL_SKIP_INIT         = 1;
localparam CTRL_BOOT_FSP_LSB      = 2;
localparam CTRL_BANK16            = 4;
localparam CTRL_REF_EN            = 5;
localparam CTRL_REF_PB            = 6;
localparam CTRL_PD_EN             = 7;
localparam CTRL_SR_EN             = 8;
localparam CTRL_ZQ_EN             = 9;
localparam CTRL_TRAIN_EN          = 10;
localparam CTRL_REFPB_FAW         = 11;

// ----------------------------------------------------------------------------
// STATUS
// ----------------------------------------------------------------------------
localparam STATUS_INIT_DONE       = 0;
localparam STATUS_ACTIVE_FSP_LSB  = 1;
localparam STATUS_SWITCH_BUSY     = 3;
localparam STATUS_COMMIT_HELD     = 4;
localparam STATUS_INIT_BUSY       = 5;
localparam STATUS_PSTATE_LSB      = 8;
localparam STATUS_OOS_LSB         = 12;
localparam STATUS_TRAIN_BUSY_LSB  = 14;
localparam STATUS_REF_UNMET_LSB   = 16;
localparam STATUS_PROG_UNMET_LSB  = 18;

// ----------------------------------------------------------------------------
// FSP_SWITCH and COMMIT
// ----------------------------------------------------------------------------
localparam FSW_TARGET_LSB         = 0;
localparam FSW_BUSY               = 8;
localparam COMMIT_SET_LSB         = 0;

// ----------------------------------------------------------------------------
// Interrupt bits
// ----------------------------------------------------------------------------
localparam IRQ_W                  = 14;
localparam IRQ_SWITCH_DONE        = 0;
localparam IRQ_SWITCH_REFUSED     = 1;
localparam IRQ_INIT_DONE          = 2;
localparam IRQ_OOS_CH0            = 3;
localparam IRQ_OOS_CH1            = 4;
localparam IRQ_TEMP_CH0           = 5;
localparam IRQ_TEMP_CH1           = 6;
localparam IRQ_DECERR             = 7;
localparam IRQ_SLVERR             = 8;
localparam IRQ_TRAIN_DONE         = 9;
localparam IRQ_REF_UNMET_CH0      = 10;
localparam IRQ_REF_UNMET_CH1      = 11;
localparam IRQ_PROG_UNMET_CH0     = 12;
localparam IRQ_PROG_UNMET_CH1     = 13;

// ----------------------------------------------------------------------------
// Address map
// ----------------------------------------------------------------------------
localparam AMAP_CH_BIT_LSB        = 0;
localparam AMAP_ROW_BASE_LSB      = 8;
localparam AMAP_ROW_BITS_LSB      = 16;
localparam AMAP_FIELD_W           = 5;
localparam AMAP_BANK0_LSB         = 0;
localparam AMAP_BANK1_LSB         = 8;
localparam AMAP_BANK2_LSB         = 16;
localparam AMAP_BANK3_LSB         = 24;
localparam AMAP_XOR_LO_LSB        = 0;
localparam AMAP_XOR_HI_LSB        = 16;
localparam AMAP_XOR_W             = 16;

// ----------------------------------------------------------------------------
// Queue and scheduler
// ----------------------------------------------------------------------------
localparam TXQ_URG_RSV_LSB        = 0;
localparam TXQ_WR_CAP_LSB         = 8;
localparam TXQ_STARVE_LSB         = 16;
localparam TXQ_STARVE_W           = 16;
localparam SCHED_WR_HI_LSB        = 0;
localparam SCHED_WR_LO_LSB        = 8;
localparam SCHED_BATCH_MIN_LSB    = 16;
localparam SCHED_BATCH_MAX_LSB    = 24;
localparam SCHED_CNT_W            = 6;
localparam SCHED_PAGE_LSB         = 0;
localparam SCHED_URG_LEVEL_LSB    = 8;
localparam [1:0] PAGE_OPEN        = 2'd0;
localparam [1:0] PAGE_CLOSED      = 2'd1;
localparam [1:0] PAGE_ADAPTIVE    = 2'd2;

// ----------------------------------------------------------------------------
// PHY, refresh, power and calibration
// ----------------------------------------------------------------------------
localparam PHY_MAX_LAT_LSB        = 0;
localparam PHY_AUTO_RETRAIN       = 8;
localparam REF_POSTPONE_LSB       = 0;
localparam REF_PULLIN_LSB         = 4;
localparam REF_IDLE_LSB           = 8;
localparam REF_MR4_PERIOD_LSB     = 0;
localparam REF_TEMP_CODE_LSB      = 16;
localparam REF_MR4_EN             = 19;
localparam PWR_PD_IDLE_LSB        = 0;
localparam PWR_SR_IDLE_LSB        = 16;
localparam CAL_PERIOD_LSB         = 0;
localparam CAL_LIMIT_LSB          = 16;
localparam REF_RATE_ENTRY_W       = 4;
localparam PWR_LAT_ENTRY_W        = 8;
localparam WIN_SWITCH_LSB         = 0;
localparam WIN_TRAIN_LSB          = 8;
localparam WIN_UPD_LSB            = 16;
localparam TEMP_CODE_W            = 3;
localparam SWITCH_CYC_W           = 16;

// ----------------------------------------------------------------------------
// QoS per port
// ----------------------------------------------------------------------------
localparam QOS_RATE_LSB           = 0;
localparam QOS_DEPTH_LSB          = 8;
localparam QOS_AGE_LSB            = 16;

/* verilator lint_on UNUSEDPARAM */
