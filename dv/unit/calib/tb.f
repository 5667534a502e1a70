rtl/mdc_calib.v
dv/checkers/mdc_calib_chk.sv
dv/unit/calib/tb_calib.sv
