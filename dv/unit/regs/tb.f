rtl/mdc_regs.v
dv/checkers/mdc_regs_chk.sv
dv/unit/regs/tb_regs.sv
