// ============================================================================
// mdc_port_slots.v : free-slot bitmap with registered candidate
// ============================================================================

module mdc_port_slots #(
    parameter NUM   = 16,
    parameter IDX_W = 4
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             alloc,
    input  wire             free_valid,
    input  wire [IDX_W-1:0] free_idx,
    output reg              avail,
    output reg  [IDX_W-1:0] cand_idx
);

  // --------------------------------------------------------------------------
  // Lowest set bit
  // --------------------------------------------------------------------------
  function [IDX_W-1:0] lowest;
    input [NUM-1:0] vector;
    integer i;
    begin
      lowest = {IDX_W{1'b0}};
      for (i = NUM - 1; i >= 0; i = i - 1) begin
        if (vector[i]) lowest = i[IDX_W-1:0];
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Candidate search on the registered bitmap
  // --------------------------------------------------------------------------
  // Both searches run on flops only, and the allocation picks between them
  // at the end. A freed slot enters the bitmap at the next edge and can be
  // handed out one cycle after that, which keeps the release logic of the
  // users off the search.
  reg  [  NUM-1:0] free_q;
  wire             do_alloc = alloc & avail;
  wire [  NUM-1:0] cand_hot = {{(NUM - 1) {1'b0}}, 1'b1} << cand_idx;
  wire [  NUM-1:0] free_left = free_q & ~cand_hot;
  wire [  NUM-1:0] free_hot = free_valid ? ({{(NUM - 1) {1'b0}}, 1'b1} << free_idx) : {NUM{1'b0}};
  wire [IDX_W-1:0] cand_stay = lowest(free_q);
  wire [IDX_W-1:0] cand_next = lowest(free_left);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q   <= {NUM{1'b1}};
      avail    <= 1'b1;
      cand_idx <= {IDX_W{1'b0}};
    end else begin
      free_q <= (do_alloc ? free_left : free_q) | free_hot;
      if (do_alloc) begin
        avail    <= |free_left;
        cand_idx <= cand_next;
      end else begin
        avail    <= |free_q;
        cand_idx <= cand_stay;
      end
    end
  end

endmodule
