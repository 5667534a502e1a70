+define+MDC_FSP_SEQ_UNIT
rtl/mdc_regs.v
rtl/mdc_regs_cfg.v
rtl/mdc_regs_cnt.v
rtl/mdc_regs_tset.v
rtl/mdc_fsp_seq.v
dv/checkers/mdc_fsp_seq_chk.sv
dv/unit/fsp_seq/tb_fsp_seq.sv
