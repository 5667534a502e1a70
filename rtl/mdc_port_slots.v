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

  reg     [  NUM-1:0] free_q;
  reg     [  NUM-1:0] free_next;
  reg     [IDX_W-1:0] first_free;
  integer             i;

  // ------------------------------------------------------------------------
  // Next bitmap and lowest free entry
  // ------------------------------------------------------------------------
  always @(*) begin
    free_next = free_q;
    if (alloc && avail) begin
      free_next[cand_idx] = 1'b0;
    end
    if (free_valid) begin
      free_next[free_idx] = 1'b1;
    end
    first_free = {IDX_W{1'b0}};
    for (i = NUM - 1; i >= 0; i = i - 1) begin
      if (free_next[i]) begin
        first_free = i[IDX_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q   <= {NUM{1'b1}};
      avail    <= 1'b1;
      cand_idx <= {IDX_W{1'b0}};
    end else begin
      free_q   <= free_next;
      avail    <= |free_next;
      cand_idx <= first_free;
    end
  end

endmodule
