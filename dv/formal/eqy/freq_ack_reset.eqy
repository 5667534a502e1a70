# ============================================================================
# freq_ack_reset.eqy : registered frequency acknowledge reset value unobserved
# ============================================================================
# Gold is the top level. Gate is the same top level with phy_freq_ack_q reset
# to all ones, the fault of mutant M60. Run from the repository root:
#   eqy -f -d <build>/eqy/freq_ack_reset dv/formal/eqy/freq_ack_reset.eqy
# Every unit but the sequencer is a black box, so its outputs are free and
# equal in both designs. The register and the sequencer it feeds are left
# unmatched and proved in one partition, both designs starting in their reset
# state with rst_n free, so a reset in mid-run is covered.

[options]
splitnets on

[gold]
read_verilog -I rtl/include rtl/mdc_top.v rtl/mdc_fsp_seq.v
read_verilog -lib -I rtl/include rtl/mdc_regs.v rtl/mdc_chan.v rtl/mdc_port_fe.v rtl/mdc_hazard.v rtl/mdc_qos_arb.v
prep -top mdc_top
flatten
dffinit -ff $adff Q ARST_VALUE
async2sync

[gate]
read_verilog -I rtl/include rtl/mdc_top.v rtl/mdc_fsp_seq.v
read_verilog -lib -I rtl/include rtl/mdc_regs.v rtl/mdc_chan.v rtl/mdc_port_fe.v rtl/mdc_hazard.v rtl/mdc_qos_arb.v
prep -top mdc_top
flatten
setparam -set ARST_VALUE 2'b11 w:phy_freq_ack_q %ci1 t:$adff %i
dffinit -ff $adff Q ARST_VALUE
async2sync

[match mdc_top]
gold-nomatch phy_freq_ack_q*
gate-nomatch phy_freq_ack_q*
gold-nomatch u_seq.*
gate-nomatch u_seq.*

[strategy sat]
use sat
depth 5

# The sequencer's timers need an unbounded engine
[strategy sby]
use sby
depth 4
engine abc pdr
