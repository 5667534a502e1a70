// ============================================================================
// mdc_addr_map.v : chunk address to channel, bank, row and column
// ============================================================================

module mdc_addr_map #(
    parameter NUM_CH = 2,
    parameter CH_IW  = 1,
    parameter TAG_W  = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    // Only the field bits of the register words are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     31:0] cfg_amap0,
    input  wire [     31:0] cfg_amap1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [     31:0] cfg_amap_xor01,
    input  wire [     31:0] cfg_amap_xor23,
    input  wire             advance,
    input  wire             in_valid,
    input  wire [     31:5] in_addr,
    input  wire [TAG_W-1:0] in_tag,
    output reg              out_valid,
    output reg  [TAG_W-1:0] out_tag,
    output reg  [CH_IW-1:0] out_ch,
    output reg  [      3:0] out_bank,
    output reg  [     15:0] out_row,
    output reg  [      5:0] out_col,
    output reg              out_decerr
);

  `include "mdc_defs.vh"
  `include "mdc_regmap.vh"

  localparam CH_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 0;
  localparam CA_W = 32 - CH_W;
  localparam COL_BASE = MDC_CHUNK_OFS_W;

  // ------------------------------------------------------------------------
  // Configuration fields
  // ------------------------------------------------------------------------
  wire [4:0] cfg_ch_bit = cfg_amap0[AMAP_CH_BIT_LSB+:AMAP_FIELD_W];
  wire [4:0] cfg_row_base = cfg_amap0[AMAP_ROW_BASE_LSB+:AMAP_FIELD_W];
  wire [4:0] cfg_row_bits = cfg_amap0[AMAP_ROW_BITS_LSB+:AMAP_FIELD_W];
  wire [4:0] cfg_bank_sel[0:3];
  wire [15:0] cfg_xor_mask[0:3];

  assign cfg_bank_sel[0] = cfg_amap1[0+:AMAP_FIELD_W];
  assign cfg_bank_sel[1] = cfg_amap1[8+:AMAP_FIELD_W];
  assign cfg_bank_sel[2] = cfg_amap1[16+:AMAP_FIELD_W];
  assign cfg_bank_sel[3] = cfg_amap1[24+:AMAP_FIELD_W];
  assign cfg_xor_mask[0] = cfg_amap_xor01[15:0];
  assign cfg_xor_mask[1] = cfg_amap_xor01[31:16];
  assign cfg_xor_mask[2] = cfg_amap_xor23[15:0];
  assign cfg_xor_mask[3] = cfg_amap_xor23[31:16];

  // Register fields count chunk address bits, the datapath counts byte bits
  wire [5:0] ch_pos = {1'b0, cfg_ch_bit} + COL_BASE[5:0];
  wire [5:0] row_pos = {1'b0, cfg_row_base} + COL_BASE[5:0];
  wire [5:0] bank_pos[0:3];

  assign bank_pos[0] = {1'b0, cfg_bank_sel[0]} + COL_BASE[5:0];
  assign bank_pos[1] = {1'b0, cfg_bank_sel[1]} + COL_BASE[5:0];
  assign bank_pos[2] = {1'b0, cfg_bank_sel[2]} + COL_BASE[5:0];
  assign bank_pos[3] = {1'b0, cfg_bank_sel[3]} + COL_BASE[5:0];

  // ------------------------------------------------------------------------
  // Derived configuration
  // ------------------------------------------------------------------------
  // These registers follow the address-map registers two cycles late. The
  // map is programmed before traffic, so no chunk sees a mixed setting.
  reg     [     4:0] row_bits_clip;
  reg     [    31:0] cap_mask_d;
  reg     [    15:0] row_mask_d;
  reg     [CA_W-1:0] excl_d;
  reg     [    31:0] cap_mask_q;
  reg     [    15:0] row_mask_q;
  reg     [CA_W-1:0] excl_q;
  reg     [     4:0] col_pos_d     [0:5];
  reg     [     4:0] col_pos_q     [0:5];
  reg     [     6:0] rank_onehot;
  integer            i;
  integer            j;
  integer            k;

  always @(*) begin
    row_bits_clip = (cfg_row_bits > 5'd16) ? 5'd16 : cfg_row_bits;
    cap_mask_d    = 32'hffff_ffff << ({1'b0, row_bits_clip} + 6'd15 + CH_W[5:0]);
    if ({1'b0, row_bits_clip} + 6'd15 + CH_W[5:0] >= 6'd32) begin
      cap_mask_d = 32'd0;
    end
    row_mask_d = ~(16'hffff << row_bits_clip);
    if (row_bits_clip == 5'd16) begin
      row_mask_d = 16'hffff;
    end
    for (i = 0; i < CA_W; i = i + 1) begin
      excl_d[i] = (i < COL_BASE)
                     || ((i[5:0] >= row_pos) && (i[5:0] < row_pos + {1'b0, row_bits_clip}))
                     || (i[5:0] == bank_pos[0]) || (i[5:0] == bank_pos[1])
                     || (i[5:0] == bank_pos[2]) || (i[5:0] == bank_pos[3]);
    end
  end

  // Column bit k is the k-th bit, from the bottom, that no other field takes
  always @(*) begin
    for (k = 0; k < 6; k = k + 1) begin
      col_pos_d[k] = 5'd0;
    end
    rank_onehot = 7'b000_0001;
    for (j = COL_BASE; j < CA_W; j = j + 1) begin
      for (k = 0; k < 6; k = k + 1) begin
        if (!excl_q[j] && rank_onehot[k]) begin
          col_pos_d[k] = j[4:0];
        end
      end
      if (!excl_q[j]) begin
        rank_onehot = {rank_onehot[5:0], 1'b0};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_mask_q <= 32'd0;
      row_mask_q <= 16'd0;
      excl_q     <= {CA_W{1'b1}};
      for (k = 0; k < 6; k = k + 1) begin
        col_pos_q[k] <= 5'd0;
      end
    end else begin
      cap_mask_q <= cap_mask_d;
      row_mask_q <= row_mask_d;
      excl_q     <= excl_d;
      for (k = 0; k < 6; k = k + 1) begin
        col_pos_q[k] <= col_pos_d[k];
      end
    end
  end

  // ------------------------------------------------------------------------
  // Stage 1: channel bit removal and capacity check
  // ------------------------------------------------------------------------
  reg              s1_valid;
  reg  [TAG_W-1:0] s1_tag;
  reg  [ CA_W-1:0] s1_caddr;
  reg  [CH_IW-1:0] s1_ch;
  reg              s1_decerr;
  reg  [ CA_W-1:0] caddr_d;
  reg  [CH_IW-1:0] ch_d;
  wire [     31:0] full_addr = {in_addr, 5'd0};

  always @(*) begin
    for (i = 0; i < CA_W; i = i + 1) begin
      caddr_d[i] = ({1'b0, i[4:0]} < ch_pos) ? full_addr[i] : full_addr[i+CH_W];
    end
    ch_d = {CH_IW{1'b0}};
    if (CH_W > 0) begin
      ch_d = full_addr[ch_pos[4:0]+:CH_IW];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else if (advance) begin
      s1_valid <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      s1_tag    <= in_tag;
      s1_caddr  <= caddr_d;
      s1_ch     <= ch_d;
      s1_decerr <= |(full_addr & cap_mask_q);
    end
  end

  // ------------------------------------------------------------------------
  // Stage 2: field extraction
  // ------------------------------------------------------------------------
  reg             s2_valid;
  reg [TAG_W-1:0] s2_tag;
  reg [CH_IW-1:0] s2_ch;
  reg             s2_decerr;
  reg [      3:0] s2_bank_raw;
  reg [     15:0] s2_row;
  reg [      5:0] s2_col;
  // Only the low sixteen bits of the shifted address form the row
  /* verilator lint_off UNUSEDSIGNAL */
  reg [ CA_W-1:0] row_shift;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    row_shift = s1_caddr >> row_pos;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else if (advance) begin
      s2_valid <= s1_valid;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      s2_tag    <= s1_tag;
      s2_ch     <= s1_ch;
      s2_decerr <= s1_decerr;
      s2_row    <= row_shift[15:0] & row_mask_q;
      for (k = 0; k < 4; k = k + 1) begin
        s2_bank_raw[k] <= s1_caddr[bank_pos[k][4:0]];
      end
      for (k = 0; k < 6; k = k + 1) begin
        s2_col[k] <= s1_caddr[col_pos_q[k]];
      end
    end
  end

  // ------------------------------------------------------------------------
  // Stage 3: bank hash
  // ------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (advance) begin
      out_valid <= s2_valid;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      out_tag    <= s2_tag;
      out_ch     <= s2_ch;
      out_decerr <= s2_decerr;
      out_row    <= s2_row;
      out_col    <= s2_col;
      for (k = 0; k < 4; k = k + 1) begin
        out_bank[k] <= s2_bank_raw[k] ^ (^(s2_row & cfg_xor_mask[k]));
      end
    end
  end

endmodule
