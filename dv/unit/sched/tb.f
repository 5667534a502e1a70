rtl/mdc_txq.v
rtl/mdc_sched_bank.v
rtl/mdc_sched_batch.v
rtl/mdc_sched_s1_bank.v
rtl/mdc_sched_s1.v
rtl/mdc_sched_head.v
rtl/mdc_sched_s2.v
rtl/mdc_sched.v
dv/checkers/mdc_txq_chk.sv
dv/checkers/mdc_formal_txq_chk.sv
dv/checkers/mdc_sched_chk.sv
dv/unit/sched/tb_sched.sv
