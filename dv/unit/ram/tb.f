+define+MDC_RAM_MACROS
rtl/mdc_ram_1r1w.v
dv/models/fakeregfile_32x46.v
dv/models/fakeregfile_64x64.v
dv/models/fakeregfile_128x64.v
dv/unit/ram/ram_check.sv
dv/unit/ram/tb_ram.sv
