rtl/mdc_tick_recip.v
rtl/mdc_tick_step.v
rtl/mdc_tick.v
rtl/mdc_calib.v
dv/checkers/mdc_tick_chk.sv
dv/checkers/mdc_calib_chk.sv
dv/unit/calib/tb_calib.sv
