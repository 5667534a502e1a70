rtl/mdc_refresh.v
dv/checkers/mdc_refresh_chk.sv
dv/unit/refresh/tb_refresh.sv
