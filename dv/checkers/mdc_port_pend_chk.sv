// ============================================================================
// mdc_port_pend_chk.sv : port-side pending terms at the channels
// ============================================================================

module mdc_port_pend_chk #(
    parameter NUM_CH = 2
) (
    input wire              clk,
    input wire              rst_n,
    input wire [NUM_CH-1:0] ins_valid,
    input wire [NUM_CH-1:0] port_chunk_pend
);

  // The late port-side term still covers the insertion cycle, so a channel
  // that watches it and its own queue never misses a chunk
  genvar ch;
  generate
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin : g_ch
      a_insert_covered :
      assert property (@(posedge clk) disable iff (!rst_n) ins_valid[ch] |-> port_chunk_pend[ch])
      else $error("channel %0d inserted a chunk that the port-side work term did not show", ch);
    end
  endgenerate

endmodule

bind mdc_top mdc_port_pend_chk #(
    .NUM_CH(NUM_CH)
) u_port_pend_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ins_valid      (ins_valid),
    .port_chunk_pend(port_chunk_pend)
);
