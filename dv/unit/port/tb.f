+define+MDC_RAM_MACROS
dv/models/fakeregfile_32x46.v
dv/models/fakeregfile_64x64.v
dv/models/fakeregfile_128x64.v
rtl/mdc_ram_1r1w.v
rtl/mdc_port_fifo.v
rtl/mdc_port_slots.v
rtl/mdc_port_burst.v
rtl/mdc_addr_map.v
rtl/mdc_port_split.v
rtl/mdc_port_wbuf.v
rtl/mdc_port_bresp.v
rtl/mdc_rd_return_bank.v
rtl/mdc_rd_return.v
rtl/mdc_port_fe.v
dv/checkers/mdc_port_fe_chk.sv
dv/checkers/mdc_rd_return_chk.sv
dv/checkers/mdc_formal_rd_return_chk.sv
dv/unit/port/port_pkg.sv
dv/unit/port/port_env.sv
dv/unit/port/tb_port.sv
