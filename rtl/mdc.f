rtl/mdc_ram_1r1w.v
rtl/mdc_sync_fifo.v
rtl/mdc_addr_map.v
rtl/mdc_port_fifo.v
rtl/mdc_port_burst.v
rtl/mdc_port_slots.v
rtl/mdc_port_split.v
rtl/mdc_port_wbuf.v
rtl/mdc_port_bresp.v
rtl/mdc_rd_return_bank.v
rtl/mdc_rd_return.v
rtl/mdc_port_fe.v
rtl/mdc_hazard_rdq.v
rtl/mdc_hazard_wrq.v
rtl/mdc_hazard.v
rtl/mdc_qos_arb.v
rtl/mdc_timing_cnt.v
rtl/mdc_timing_derive.v
rtl/mdc_timing_faw.v
rtl/mdc_timing_slot.v
rtl/mdc_timing_mask.v
rtl/mdc_timing_chan.v
rtl/mdc_timing_bank.v
rtl/mdc_timing.v
rtl/mdc_txq.v
rtl/mdc_sched_head.v
rtl/mdc_sched_bank.v
rtl/mdc_sched_s1_bank.v
rtl/mdc_sched_s1.v
rtl/mdc_sched_s2.v
rtl/mdc_sched_batch.v
rtl/mdc_sched.v
rtl/mdc_phy_if.v
rtl/mdc_refresh.v
rtl/mdc_refresh_deadline.v
rtl/mdc_refresh_progress.v
rtl/mdc_power.v
rtl/mdc_calib.v
rtl/mdc_chan.v
rtl/mdc_regs.v
rtl/mdc_regs_cfg.v
rtl/mdc_regs_cnt.v
rtl/mdc_regs_tset.v
rtl/mdc_tick_recip.v
rtl/mdc_tick_step.v
rtl/mdc_tick.v
rtl/mdc_fsp_seq.v
rtl/mdc_top.v
