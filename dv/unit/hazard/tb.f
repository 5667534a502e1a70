rtl/mdc_hazard_rdq.v
rtl/mdc_hazard_wrq.v
rtl/mdc_hazard.v
rtl/mdc_qos_arb.v
dv/checkers/mdc_hazard_chk.sv
dv/checkers/mdc_formal_hazard_chk.sv
dv/checkers/mdc_qos_arb_chk.sv
dv/unit/hazard/tb_hazard.sv
