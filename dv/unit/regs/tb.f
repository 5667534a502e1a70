rtl/mdc_regs.v
rtl/mdc_regs_cfg.v
rtl/mdc_regs_cnt.v
rtl/mdc_regs_tset.v
dv/checkers/mdc_regs_chk.sv
dv/unit/regs/tb_regs.sv
