rtl/mdc_power.v
dv/checkers/mdc_power_chk.sv
dv/unit/power/tb_power.sv
