# ============================================================================
# reset_equiv.sby : reset-value mutants proved equivalent
# ============================================================================
# Each task builds a miter of a partition (gold) and the same partition with
# the mutated reset value (gate), from the script named after the mutant.
# Both sides share every input, rst_n included, which stays free, so a reset
# in any cycle is covered. The initial state is the reset state of each side,
# written into the registers by simulating the miter with rst_n low. The
# assertion is that every output of the partition agrees in every cycle.
# ABC's scorr merges the registers that are equivalent by induction before
# pdr, so each task is an unbounded proof.

[tasks]
m19
m33
m60

[options]
mode prove

[engines]
abc scorr; pdr

[script]
m19: script m19.ys
m33: script m33.ys
m60: script m60.ys
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
sim -clock in_clk -resetn in_rst_n -rstlen 2 -n 1 -zinit -w miter
select -assert-none t:$adff %co1 w:* %i a:init %d

[files]
../../../rtl/include/mdc_defs.vh
../../../rtl/include/mdc_tset.vh
../../../rtl/include/mdc_regmap.vh
m19: ../../../rtl/include/mdc_sched.vh
m19: ../../../rtl/include/mdc_timing.vh
m19: ../../../rtl/include/mdc_slot_class.vh
m19: ../../../rtl/mdc_chan.v
m19: ../../../rtl/mdc_txq.v
m19: ../../../rtl/mdc_sched.v
m19: ../../../rtl/mdc_sched_bank.v
m19: ../../../rtl/mdc_sched_batch.v
m19: ../../../rtl/mdc_sched_s1.v
m19: ../../../rtl/mdc_sched_s1_bank.v
m19: ../../../rtl/mdc_sched_head.v
m19: ../../../rtl/mdc_sched_s2.v
m19: ../../../rtl/mdc_timing.v
m19: ../../../rtl/mdc_phy_if.v
m19: ../../../rtl/mdc_refresh.v
m19: ../../../rtl/mdc_calib.v
m19: ../../../rtl/mdc_power.v
m19: m19.ys
m33: ../../../rtl/mdc_refresh_deadline.v
m33: m33.ys
m60: ../../../rtl/mdc_top.v
m60: ../../../rtl/mdc_fsp_seq.v
m60: ../../../rtl/mdc_regs.v
m60: ../../../rtl/mdc_chan.v
m60: ../../../rtl/mdc_port_fe.v
m60: ../../../rtl/mdc_hazard.v
m60: ../../../rtl/mdc_qos_arb.v
m60: m60.ys
