// ============================================================================
// mdc_hazard_wrq.v : pool order of one port's write chunks
// ============================================================================

module mdc_hazard_wrq #(
    parameter DEPTH  = 16,
    parameter PTR_W  = 5,
    parameter CNT_W  = 6,
    parameter SLOT_W = 7
) (
    input wire clk,
    input wire rst_n,

    input wire              push_valid,
    input wire [SLOT_W-1:0] push_bslot,

    input  wire              pop,
    output wire              head_present,
    output wire [SLOT_W-1:0] head_bslot
);

  localparam integer LAST_ENTRY = DEPTH - 1;
  localparam [PTR_W-1:0] LAST = LAST_ENTRY[PTR_W-1:0];

  // --------------------------------------------------------------------------
  // Storage and pointers
  // --------------------------------------------------------------------------
  reg  [SLOT_W-1:0] bslot_mem[0:DEPTH-1];
  reg  [ PTR_W-1:0] rd_ptr_q;
  reg  [ PTR_W-1:0] wr_ptr_q;
  reg  [ CNT_W-1:0] count_q;

  wire              do_pop;

  assign do_pop = pop && (count_q != {CNT_W{1'b0}});

  always @(posedge clk) begin
    if (push_valid) begin
      bslot_mem[wr_ptr_q] <= push_bslot;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= {PTR_W{1'b0}};
      wr_ptr_q <= {PTR_W{1'b0}};
      count_q  <= {CNT_W{1'b0}};
    end else begin
      if (push_valid) begin
        wr_ptr_q <= (wr_ptr_q == LAST) ? {PTR_W{1'b0}} : wr_ptr_q + 1'b1;
      end
      if (do_pop) begin
        rd_ptr_q <= (rd_ptr_q == LAST) ? {PTR_W{1'b0}} : rd_ptr_q + 1'b1;
      end
      case ({
        push_valid, do_pop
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
  assign head_present = (count_q != {CNT_W{1'b0}});
  assign head_bslot   = bslot_mem[rd_ptr_q];

endmodule
