// ============================================================================
// lint.vlt : Verilator lint waivers with reasons
// ============================================================================
`verilator_config

// AxLOCK, AxCACHE, AxPROT and AxQOS are accepted and ignored, as the
// specification states for every port.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mdc_top.v" -match "*'axi?_a?lock'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mdc_top.v" -match "*'axi?_a?cache'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mdc_top.v" -match "*'axi?_a?prot'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mdc_top.v" -match "*'axi?_a?qos'*"

// The frequency-change sequencer is not in this release. Its handshake
// inputs and the register block's sequencer outputs have no load yet.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mdc_top.v" -match "*'phy_freq_ack'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mdc_top.v" -match "*'clkm_ack'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mdc_top.v" -match "*'tset_target'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mdc_top.v" -match "*'active_fsp'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mdc_top.v" -match "*'init_req'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mdc_top.v" -match "*'switch_*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mdc_top.v" -match "*'seq_mr*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mdc_top.v" -match "*'chan_idle'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mdc_top.v" -match "*'chan_tm_idle'*"
