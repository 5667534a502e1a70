rtl/mdc_timing_cnt.v
rtl/mdc_timing_derive.v
rtl/mdc_timing_faw.v
rtl/mdc_timing_slot.v
rtl/mdc_timing_mask.v
rtl/mdc_timing_chan.v
rtl/mdc_timing_bank.v
rtl/mdc_timing.v
dv/checkers/mdc_timing_chk.sv
dv/unit/timing/tb_timing_pkg.sv
dv/unit/timing/tb_timing.sv
