# ============================================================================
# m33.ys : refresh rank stage against its mutant M33
# ============================================================================
# Gold is the partition of the refresh deadline unit that holds
# age_rank_s2. Gate is the same partition with every age_rank_s2 register
# reset to all ones, the fault of mutant M33 (its line sets {SUM_W{1'b1}}).
#
# Cut
# age_rank_s2 is loaded in every cycle outside reset, so a reset value can
# be seen only in the cycles while rst_n is low and in the first cycle after
# it rises. In those cycles it reaches nothing but the stage 3 compares
# (age_due and age_due_win), whose reductions are the D inputs of
# ref_age_force_q and ref_age_pay_q. The partition is therefore the age_rank_s2 registers, the
# live_s2 register that masks the compare, and the logic from age_rank_s2
# forward to those D inputs. Its inputs (the stage 2 D inputs, live_s1,
# zero_s2, win_add and the deadline) are free in the proof, which allows
# more than the unit can drive, and the rest of the unit is identical in
# both designs. If the outputs of the partition agree in every cycle from
# reset for every input sequence, the two units agree by induction over
# the cycles. live_s2 has to be inside the cut, because its reset value is
# what hides age_rank_s2 in the first cycle.

read_verilog -I. mdc_refresh_deadline.v
hierarchy -top mdc_refresh_deadline
proc
opt_clean

# Partition
select -set rank t:$adff w:age_rank_s2* %ci1 %i
select -set live t:$adff w:live_s2 %ci1 %i
select -assert-count 8 @rank
select -assert-count 1 @live
select -set cone @rank %co*:-$adff[D] t:$adff %d
submod -name gold @rank @live %u @cone %u
hierarchy -top gold
opt_clean

# Mutant
copy gold gate
select -assert-count 8 gate/t:$adff gate/w:age_rank_s2* %ci1 %i gate/r:ARST_VALUE=10'b0000000000 %i
setparam -set ARST_VALUE 10'b1111111111 gate/t:$adff gate/w:age_rank_s2* %ci1 %i
select -assert-count 8 gate/t:$adff gate/w:age_rank_s2* %ci1 %i gate/r:ARST_VALUE=10'b1111111111 %i
