--timescale 1ps/1ps
+incdir+dv/tb
dv/tb/mdc_dv_pkg.sv
dv/tb/mdc_clkm_model.sv
dv/tb/mdc_phy_model.sv
dv/unit/models/tb_models.sv
