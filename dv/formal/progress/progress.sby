# ============================================================================
# progress.sby : a starved queue entry issues within a bound
# ============================================================================

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 30
cover: mode cover
cover: depth 20

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -I. mdc_txq.v mdc_sched_bank.v mdc_sched_batch.v mdc_sched_head.v mdc_sched_s1_bank.v mdc_sched_s1.v mdc_sched_s2.v mdc_sched.v progress_formal.sv formal_reset.sv formal_first_free.sv --top progress_formal
prep -top progress_formal
flatten
memory_map
techmap
setundef -anyseq
opt_clean

[files]
../../../rtl/include/mdc_defs.vh
../../../rtl/include/mdc_tset.vh
../../../rtl/include/mdc_regmap.vh
../../../rtl/include/mdc_sched.vh
../../../rtl/include/mdc_timing.vh
../../../rtl/include/mdc_slot_class.vh
../../../rtl/mdc_txq.v
../../../rtl/mdc_sched_bank.v
../../../rtl/mdc_sched_batch.v
../../../rtl/mdc_sched_head.v
../../../rtl/mdc_sched_s1_bank.v
../../../rtl/mdc_sched_s1.v
../../../rtl/mdc_sched_s2.v
../../../rtl/mdc_sched.v
progress_formal.sv
../common/formal_reset.sv
../common/formal_first_free.sv
