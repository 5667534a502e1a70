// ============================================================================
// mdc_defs.vh : block-wide sizes, opcodes and chunk fields
// ============================================================================

// Every including module uses only part of the constant set.
/* verilator lint_off UNUSEDPARAM */
// ----------------------------------------------------------------------------
// Block sizes
// ----------------------------------------------------------------------------
localparam MDC_NUM_PORTS      = 4;
localparam MDC_PORT_W         = 2;
localparam MDC_AXI_ADDR_W     = 32;
localparam MDC_AXI_ID_W       = 6;
localparam MDC_APB_ADDR_W     = 12;
localparam MDC_NUM_FSP        = 4;
localparam MDC_FSP_W          = 2;

// ----------------------------------------------------------------------------
// Chunk and PHY data
// ----------------------------------------------------------------------------
localparam MDC_CHUNK_BYTES    = 32;
localparam MDC_CHUNK_OFS_W    = 5;
localparam MDC_CHUNK_W        = 256;
localparam MDC_CHUNK_STRB_W   = 32;
localparam MDC_PHY_DATA_W     = 128;
localparam MDC_PHY_MASK_W     = 16;
localparam MDC_BEATS          = 2;

// ----------------------------------------------------------------------------
// Channel address
// ----------------------------------------------------------------------------
localparam MDC_BANK_W         = 4;
localparam MDC_NUM_BANKS      = 16;
localparam MDC_BG_W           = 2;
localparam MDC_NUM_BGS        = 4;
localparam MDC_ROW_W          = 16;
localparam MDC_COL_W          = 6;
localparam MDC_CADDR_W        = 26;
localparam MDC_MRA_W          = 8;
localparam MDC_MROP_W         = 8;

// ----------------------------------------------------------------------------
// Queues and buffers
// ----------------------------------------------------------------------------
localparam MDC_TXQ_DEPTH      = 48;
localparam MDC_TXQ_IDX_W      = 6;
localparam MDC_TXQ_CNT_W      = 7;
localparam MDC_SLOT_W         = 7;
localparam MDC_WPOOL_SIZE     = 68;
localparam MDC_WPOOL_IDX_W    = 7;
localparam MDC_WB_RD_LAT      = 2;

// Per-port sizes, packed 8 bits a port, port 0 in the low byte
localparam [31:0] MDC_PORT_DATA_BYTES = {8'd8, 8'd16, 8'd32, 8'd16};
localparam [31:0] MDC_PORT_RD_TXNS    = {8'd8, 8'd32, 8'd32, 8'd32};
localparam [31:0] MDC_PORT_WR_TXNS    = {8'd4, 8'd16, 8'd16, 8'd16};
localparam [31:0] MDC_PORT_RD_SLOTS   = {8'd16, 8'd48, 8'd128, 8'd48};
localparam [31:0] MDC_PORT_WR_SLOTS   = {8'd4, 8'd16, 8'd32, 8'd16};
// Write-pool index of slot 0 of each port
localparam [31:0] MDC_PORT_WPOOL_BASE = {8'd64, 8'd48, 8'd16, 8'd0};

// ----------------------------------------------------------------------------
// PHY command opcodes
// ----------------------------------------------------------------------------
localparam MDC_OP_W           = 5;
localparam [4:0] MDC_OP_NOP   = 5'd0;
localparam [4:0] MDC_OP_ACT   = 5'd1;
localparam [4:0] MDC_OP_RD    = 5'd2;
localparam [4:0] MDC_OP_WR    = 5'd3;
localparam [4:0] MDC_OP_MWR   = 5'd4;
localparam [4:0] MDC_OP_PRE   = 5'd5;
localparam [4:0] MDC_OP_PREA  = 5'd6;
localparam [4:0] MDC_OP_REFAB = 5'd7;
localparam [4:0] MDC_OP_REFPB = 5'd8;
localparam [4:0] MDC_OP_MRW   = 5'd9;
localparam [4:0] MDC_OP_MRR   = 5'd10;
localparam [4:0] MDC_OP_PDE   = 5'd11;
localparam [4:0] MDC_OP_PDX   = 5'd12;
localparam [4:0] MDC_OP_SRE   = 5'd13;
localparam [4:0] MDC_OP_SRX   = 5'd14;
localparam [4:0] MDC_OP_ZQS   = 5'd15;
localparam [4:0] MDC_OP_ZQL   = 5'd16;

// ----------------------------------------------------------------------------
// Maintenance requesters at the scheduler
// ----------------------------------------------------------------------------
localparam MDC_NUM_MREQ       = 4;
localparam MDC_MREQ_REFRESH   = 0;
localparam MDC_MREQ_CALIB     = 1;
localparam MDC_MREQ_POWER     = 2;
localparam MDC_MREQ_SEQ       = 3;

// Read destination tag kinds in the capture FIFO
localparam MDC_RDEST_PORT     = 1'b0;
localparam MDC_RDEST_MAINT    = 1'b1;

/* verilator lint_on UNUSEDPARAM */
