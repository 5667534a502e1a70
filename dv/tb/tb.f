--timescale 1ps/1ps
+incdir+dv/tb
-f rtl/mdc.f
dv/tb/mdc_dv_pkg.sv
dv/tb/mdc_clkm_model.sv
dv/tb/mdc_phy_model.sv
dv/tb/mdc_apb_master.sv
dv/tb/mdc_axi_master.sv
dv/tb/tb_top.sv
