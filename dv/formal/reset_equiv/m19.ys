# ============================================================================
# m19.ys : slot queue index against its mutant M19
# ============================================================================
# Gold is the partition of the channel that holds the scheduler's
# slot_qidx. Gate is the same partition with slot_qidx reset to all ones,
# the fault of mutant M19 (its line sets {IDX_W{1'b1}}).
#
# Cut
# slot_qidx is loaded from the pick in every cycle outside reset, so its
# reset value can be seen only while rst_n is low and in the first cycle
# after it rises. It is read by nothing but the entry compares of two
# vectors: the scheduler's field select (slot_entry) and the queue's leave
# vector (txq_leave). Stage 1 has its own copy of the index. Each compare is
# gated by a valid flop of its slot copy (slot_valid_q for the field select,
# slot_valid_txq_q for the queue), both reset to 0, which holds it low in
# those cycles. The partition is therefore slot_qidx, the two valid flops
# and the logic on the paths from them to the two vectors, which are its
# outputs. The scheduler
# and the queue are flattened into the channel so that the paths cross
# their ports, and the other units are read as black boxes. The inputs of
# the partition (the pick, the opcode and maintenance flops of both copies
# and the power-state drop) are
# free in the proof, which allows more than the channel can drive. The rest
# of the channel is identical in both designs and sees the partition only
# through its outputs, so if those agree in every cycle from reset for every
# input sequence, the two channels agree by induction over the cycles.

read_verilog -I. mdc_chan.v mdc_txq.v mdc_sched.v mdc_sched_bank.v mdc_sched_batch.v
read_verilog -I. mdc_sched_s1.v mdc_sched_s1_bank.v mdc_sched_head.v mdc_sched_s2.v
read_verilog -lib -I. mdc_timing.v mdc_phy_if.v mdc_refresh.v mdc_calib.v mdc_power.v
hierarchy -top mdc_chan
proc
flatten
opt_clean

# Readers of slot_qidx, the 48 entry compares of each vector
select -set qidx t:$adff w:u_sched.slot_qidx %ci1 %i
select -set valid t:$adff w:u_sched.slot_valid_q w:u_sched.slot_valid_txq_q %u %ci1 %i
select -assert-count 1 @qidx
select -assert-count 2 @valid
select -assert-count 96 @qidx %co2 w:* %d @qidx %d

# Partition
select -set vectors w:u_sched.slot_entry w:u_txq.txq_leave
select -assert-count 2 @vectors
select -set ahead @qidx @valid %u %co*:-$adff,$dff[D]:-mdc_timing,mdc_phy_if,mdc_refresh,mdc_calib,mdc_power
select -set behind @vectors %ci*:-$adff,$dff[Q]:-mdc_timing,mdc_phy_if,mdc_refresh,mdc_calib,mdc_power
select -set paths @ahead @behind %i t:$adff t:$dff %u %d
submod -name gold @qidx @valid %u @paths %u
hierarchy -top gold
opt_clean

# Mutant
copy gold gate
select -assert-count 1 gate/t:$adff gate/w:u_sched.slot_qidx %ci1 %i gate/r:ARST_VALUE=6'b000000 %i
setparam -set ARST_VALUE 6'b111111 gate/t:$adff gate/w:u_sched.slot_qidx %ci1 %i
select -assert-count 1 gate/t:$adff gate/w:u_sched.slot_qidx %ci1 %i gate/r:ARST_VALUE=6'b111111 %i
