# ============================================================================
# timing.sby : no command released early, bank timing engine
# ============================================================================

[tasks]
prove
bmc
bmc3

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 24
bmc3: mode bmc
bmc3: depth 16

[engines]
prove: abc pdr
bmc: smtbmc yices
bmc3: smtbmc boolector

[script]
prove: read_slang -DFORMAL -I. mdc_timing_cnt.v mdc_timing.v mdc_timing_chk.sv timing_formal.sv --top timing_formal
bmc: read_slang -DFORMAL -I. mdc_timing_cnt.v mdc_timing.v mdc_timing_chk.sv timing_formal.sv --top timing_formal
bmc3: read_slang -DFORMAL -I. -G CNT_W=3 mdc_timing_cnt.v mdc_timing.v mdc_timing_chk.sv timing_formal.sv --top timing_formal
prep -top timing_formal

[files]
../../../rtl/include/mdc_defs.vh
../../../rtl/include/mdc_tset.vh
../../../rtl/mdc_timing_cnt.v
../../../rtl/mdc_timing.v
../../../dv/checkers/mdc_timing_chk.sv
timing_formal.sv
