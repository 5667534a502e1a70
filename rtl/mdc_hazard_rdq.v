// ============================================================================
// mdc_hazard_rdq.v : waiting read chunks of one port
// ============================================================================

module mdc_hazard_rdq #(
    parameter DEPTH   = 16,
    parameter PTR_W   = 4,
    parameter CNT_W   = 5,
    parameter CADDR_W = 26,
    parameter SLOT_W  = 7,
    parameter IDX_W   = 7
) (
    input wire clk,
    input wire rst_n,

    input wire               push_valid,
    input wire [ SLOT_W-1:0] push_bslot,
    input wire [CADDR_W-1:0] push_caddr,
    input wire               push_dep_valid,
    input wire [  IDX_W-1:0] push_dep_idx,

    input wire             clr_valid,
    input wire [IDX_W-1:0] clr_idx,

    input  wire               pop,
    output wire               head_valid,
    output wire [ SLOT_W-1:0] head_bslot,
    output wire [CADDR_W-1:0] head_caddr,
    output wire [  CNT_W-1:0] count
);

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------
  reg  [ SLOT_W-1:0] bslot_mem   [0:DEPTH-1];
  reg  [CADDR_W-1:0] caddr_mem   [0:DEPTH-1];
  reg  [  IDX_W-1:0] dep_idx_mem [0:DEPTH-1];
  reg  [  DEPTH-1:0] dep_valid_q;

  reg  [  PTR_W-1:0] rd_ptr_q;
  reg  [  PTR_W-1:0] wr_ptr_q;
  reg  [  CNT_W-1:0] count_q;

  wire               do_push;
  wire               do_pop;

  localparam integer LAST_ENTRY = DEPTH - 1;
  localparam [PTR_W-1:0] LAST = LAST_ENTRY[PTR_W-1:0];

  assign do_push = push_valid;
  assign do_pop  = pop && (count_q != {CNT_W{1'b0}});

  // --------------------------------------------------------------------------
  // Payload, written only at push
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (do_push) begin
      bslot_mem[wr_ptr_q]   <= push_bslot;
      caddr_mem[wr_ptr_q]   <= push_caddr;
      dep_idx_mem[wr_ptr_q] <= push_dep_idx;
    end
  end

  // --------------------------------------------------------------------------
  // Dependency flags, cleared by index broadcast
  // --------------------------------------------------------------------------
  wire [DEPTH-1:0] dep_cleared;

  genvar ge;
  generate
    for (ge = 0; ge < DEPTH; ge = ge + 1) begin : g_entry
      assign dep_cleared[ge] = clr_valid && (dep_idx_mem[ge] == clr_idx);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dep_valid_q <= {DEPTH{1'b0}};
    end else begin
      dep_valid_q <= dep_valid_q & ~dep_cleared;
      if (do_push) begin
        dep_valid_q[wr_ptr_q] <= push_dep_valid;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Pointers
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= {PTR_W{1'b0}};
      wr_ptr_q <= {PTR_W{1'b0}};
      count_q  <= {CNT_W{1'b0}};
    end else begin
      if (do_push) begin
        wr_ptr_q <= (wr_ptr_q == LAST) ? {PTR_W{1'b0}} : wr_ptr_q + 1'b1;
      end
      if (do_pop) begin
        rd_ptr_q <= (rd_ptr_q == LAST) ? {PTR_W{1'b0}} : rd_ptr_q + 1'b1;
      end
      case ({
        do_push, do_pop
      })
        2'b10:   count_q <= count_q + 1'b1;
        2'b01:   count_q <= count_q - 1'b1;
        default: count_q <= count_q;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Head
  // --------------------------------------------------------------------------
  assign head_valid = (count_q != {CNT_W{1'b0}}) && !dep_valid_q[rd_ptr_q];
  assign head_bslot = bslot_mem[rd_ptr_q];
  assign head_caddr = caddr_mem[rd_ptr_q];
  assign count      = count_q;

endmodule
