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

// STATUS.ACTIVE_FSP is read inside the register block, and no other unit
// at the top level needs the set point number.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mdc_top.v" -match "*'active_fsp'*"

// Only PPROT[0], the privileged bit, decides an access, and PADDR[1:0] is
// ignored because every register is a 32-bit word.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mdc_regs.v" -match "*apb_pprot*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mdc_regs.v" -match "*apb_paddr*"

// No requester reads the pick of the scheduler, which reaches the slot
// register and the bound checkers of the channel only.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mdc_chan.v" -match "*'pick_*'*"
