rtl/mdc_sync_fifo.v
rtl/mdc_phy_if.v
rtl/mdc_ram_1r1w.v
dv/checkers/mdc_phy_if_chk.sv
dv/unit/ram/ram_check.sv
dv/unit/phy_if/tb_phy_if.sv
