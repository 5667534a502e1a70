// ============================================================================
// mdc_qos_arb_probe.sv : bucket levels of the mdc_qos_arb netlist
// ============================================================================
// The qos_share bucket model reads g_bucket[p].qos_token_q by hierarchical
// name, which the flattened netlist lacks. This instance array rebuilds the
// levels from the netlist's token flops. Each flop is mapped with its output
// inverted and resets with QN high, so the level is the inverse of QN.

module mdc_qos_arb_probe (
    input wire [15:0] token_qn
);

  wire [15:0] qos_token_q = ~token_qn;

endmodule

bind mdc_qos_arb mdc_qos_arb_probe g_bucket[3:0] (
    .token_qn({
        \g_bucket[3].qos_token_q[15]$_DFF_PN0_ .QN,
        \g_bucket[3].qos_token_q[14]$_DFF_PN0_ .QN,
        \g_bucket[3].qos_token_q[13]$_DFF_PN0_ .QN,
        \g_bucket[3].qos_token_q[12]$_DFF_PN0_ .QN,
        \g_bucket[3].qos_token_q[11]$_DFF_PN0_ .QN,
        \g_bucket[3].qos_token_q[10]$_DFF_PN0_ .QN,
        \g_bucket[3].qos_token_q[9]$_DFF_PN0_ .QN,
        \g_bucket[3].qos_token_q[8]$_DFF_PN0_ .QN,
        \g_bucket[3].qos_token_q[7]$_DFF_PN0_ .QN,
        \g_bucket[3].qos_token_q[6]$_DFF_PN0_ .QN,
        \g_bucket[3].qos_token_q[5]$_DFF_PN0_ .QN,
        \g_bucket[3].qos_token_q[4]$_DFF_PN0_ .QN,
        \g_bucket[3].qos_token_q[3]$_DFF_PN0_ .QN,
        \g_bucket[3].qos_token_q[2]$_DFF_PN0_ .QN,
        \g_bucket[3].qos_token_q[1]$_DFF_PN0_ .QN,
        \g_bucket[3].qos_token_q[0]$_DFF_PN0_ .QN,
        \g_bucket[2].qos_token_q[15]$_DFF_PN0_ .QN,
        \g_bucket[2].qos_token_q[14]$_DFF_PN0_ .QN,
        \g_bucket[2].qos_token_q[13]$_DFF_PN0_ .QN,
        \g_bucket[2].qos_token_q[12]$_DFF_PN0_ .QN,
        \g_bucket[2].qos_token_q[11]$_DFF_PN0_ .QN,
        \g_bucket[2].qos_token_q[10]$_DFF_PN0_ .QN,
        \g_bucket[2].qos_token_q[9]$_DFF_PN0_ .QN,
        \g_bucket[2].qos_token_q[8]$_DFF_PN0_ .QN,
        \g_bucket[2].qos_token_q[7]$_DFF_PN0_ .QN,
        \g_bucket[2].qos_token_q[6]$_DFF_PN0_ .QN,
        \g_bucket[2].qos_token_q[5]$_DFF_PN0_ .QN,
        \g_bucket[2].qos_token_q[4]$_DFF_PN0_ .QN,
        \g_bucket[2].qos_token_q[3]$_DFF_PN0_ .QN,
        \g_bucket[2].qos_token_q[2]$_DFF_PN0_ .QN,
        \g_bucket[2].qos_token_q[1]$_DFF_PN0_ .QN,
        \g_bucket[2].qos_token_q[0]$_DFF_PN0_ .QN,
        \g_bucket[1].qos_token_q[15]$_DFF_PN0_ .QN,
        \g_bucket[1].qos_token_q[14]$_DFF_PN0_ .QN,
        \g_bucket[1].qos_token_q[13]$_DFF_PN0_ .QN,
        \g_bucket[1].qos_token_q[12]$_DFF_PN0_ .QN,
        \g_bucket[1].qos_token_q[11]$_DFF_PN0_ .QN,
        \g_bucket[1].qos_token_q[10]$_DFF_PN0_ .QN,
        \g_bucket[1].qos_token_q[9]$_DFF_PN0_ .QN,
        \g_bucket[1].qos_token_q[8]$_DFF_PN0_ .QN,
        \g_bucket[1].qos_token_q[7]$_DFF_PN0_ .QN,
        \g_bucket[1].qos_token_q[6]$_DFF_PN0_ .QN,
        \g_bucket[1].qos_token_q[5]$_DFF_PN0_ .QN,
        \g_bucket[1].qos_token_q[4]$_DFF_PN0_ .QN,
        \g_bucket[1].qos_token_q[3]$_DFF_PN0_ .QN,
        \g_bucket[1].qos_token_q[2]$_DFF_PN0_ .QN,
        \g_bucket[1].qos_token_q[1]$_DFF_PN0_ .QN,
        \g_bucket[1].qos_token_q[0]$_DFF_PN0_ .QN,
        \g_bucket[0].qos_token_q[15]$_DFF_PN0_ .QN,
        \g_bucket[0].qos_token_q[14]$_DFF_PN0_ .QN,
        \g_bucket[0].qos_token_q[13]$_DFF_PN0_ .QN,
        \g_bucket[0].qos_token_q[12]$_DFF_PN0_ .QN,
        \g_bucket[0].qos_token_q[11]$_DFF_PN0_ .QN,
        \g_bucket[0].qos_token_q[10]$_DFF_PN0_ .QN,
        \g_bucket[0].qos_token_q[9]$_DFF_PN0_ .QN,
        \g_bucket[0].qos_token_q[8]$_DFF_PN0_ .QN,
        \g_bucket[0].qos_token_q[7]$_DFF_PN0_ .QN,
        \g_bucket[0].qos_token_q[6]$_DFF_PN0_ .QN,
        \g_bucket[0].qos_token_q[5]$_DFF_PN0_ .QN,
        \g_bucket[0].qos_token_q[4]$_DFF_PN0_ .QN,
        \g_bucket[0].qos_token_q[3]$_DFF_PN0_ .QN,
        \g_bucket[0].qos_token_q[2]$_DFF_PN0_ .QN,
        \g_bucket[0].qos_token_q[1]$_DFF_PN0_ .QN,
        \g_bucket[0].qos_token_q[0]$_DFF_PN0_ .QN
    })
);
