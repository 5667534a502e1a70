// ============================================================================
// mdc_gate_seq.v : ASAP7 flop models for Verilator gate-level runs
// ============================================================================
// The PDK models build their flops from UDPs, which Verilator evaluates like
// continuous logic, so data can pass two flops on one clock edge. These
// models update on the clock edge with nonblocking assignments instead. Only
// the flops that synthesis uses for the gate-level units are given.

module DFFASRHQNx1_ASAP7_75t_R (
    QN,
    D,
    RESETN,
    SETN,
    CLK
);
  output reg QN;
  input D;
  input RESETN;
  input SETN;
  input CLK;

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) begin
      QN <= 1'b0;
    end else if (!RESETN) begin
      QN <= 1'b1;
    end else begin
      QN <= ~D;
    end
  end
endmodule

module DFFHQx4_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output reg Q;
  input D;
  input CLK;

  always @(posedge CLK) begin
    Q <= D;
  end
endmodule
