# ============================================================================
# m60.ys : frequency acknowledge and sequencer against mutant M60
# ============================================================================
# Gold is the partition of the top level that holds phy_freq_ack_q. Gate is
# the same partition with phy_freq_ack_q reset to all ones, the fault of
# mutant M60 (its line sets {NUM_CH{1'b1}}).
#
# Cut
# phy_freq_ack_q is loaded from the pins in every cycle outside reset, and
# its only reader is the sequencer. The partition is the register and the
# whole sequencer, whose reset state (ST_IDLE with phy_freq_req low) is what
# keeps the acknowledge from being acted on in the first cycle after reset.
# Every other unit is read as a black box, so the inputs of the partition
# (register fields, channel flags, grants and the handshake pins) are free in
# the proof, which allows more than the top level can drive. The rest of the
# top level is identical in both designs and sees the partition only through
# its outputs, so if those agree in every cycle from reset for every input
# sequence, the two top levels agree by induction over the cycles.

read_verilog -I. mdc_top.v mdc_fsp_seq.v
read_verilog -lib -I. mdc_regs.v mdc_chan.v mdc_port_fe.v mdc_hazard.v mdc_qos_arb.v
hierarchy -top mdc_top
proc
opt_clean

# Partition
select -set ack t:$adff w:phy_freq_ack_q %ci1 %i
select -assert-count 1 @ack
select -assert-count 1 c:u_seq
submod -name gold @ack c:u_seq %u
hierarchy -top gold
flatten
opt_clean

# Mutant
copy gold gate
select -assert-count 1 gate/t:$adff gate/w:phy_freq_ack_q %ci1 %i gate/r:ARST_VALUE=2'b00 %i
setparam -set ARST_VALUE 2'b11 gate/t:$adff gate/w:phy_freq_ack_q %ci1 %i
select -assert-count 1 gate/t:$adff gate/w:phy_freq_ack_q %ci1 %i gate/r:ARST_VALUE=2'b11 %i
