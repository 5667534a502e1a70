--timescale 1ps/1ps
+incdir+dv/tb
+incdir+dv/tests
-f rtl/mdc.f
dv/tb/mdc_dv_pkg.sv
dv/tests/mdc_ref_pkg.sv
dv/tb/mdc_join_mon.sv
dv/tb/mdc_clkm_model.sv
dv/tb/mdc_phy_model.sv
dv/tb/mdc_apb_master.sv
dv/tb/mdc_axi_master.sv
dv/tests/mdc_axi_bfm.sv
dv/checkers/mdc_regs_chk.sv
dv/checkers/mdc_port_fe_chk.sv
dv/checkers/mdc_rd_return_chk.sv
dv/checkers/mdc_hazard_chk.sv
dv/checkers/mdc_qos_arb_chk.sv
dv/checkers/mdc_txq_chk.sv
dv/checkers/mdc_sched_chk.sv
dv/checkers/mdc_timing_chk.sv
dv/checkers/mdc_phy_if_chk.sv
dv/checkers/mdc_chan_chk.sv
dv/checkers/mdc_refresh_chk.sv
dv/checkers/mdc_refresh_pair_chk.sv
dv/checkers/mdc_fsp_seq_chk.sv
dv/checkers/mdc_power_chk.sv
dv/checkers/mdc_calib_chk.sv
dv/checkers/mdc_port_pend_chk.sv
dv/checkers/mdc_progress_chk.sv
dv/checkers/mdc_tick_chk.sv
dv/tb/tb_top.sv
