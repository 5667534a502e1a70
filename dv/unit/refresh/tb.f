rtl/mdc_refresh.v
rtl/mdc_refresh_deadline.v
rtl/mdc_refresh_progress.v
dv/checkers/mdc_refresh_chk.sv
dv/unit/refresh/tb_refresh.sv
