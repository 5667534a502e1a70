# ============================================================================
# fsp_seq.sby : no command while the sequencer holds a frequency change
# ============================================================================

[tasks]
prove
prove3
bmc

[options]
prove: mode prove
prove3: mode prove
bmc: mode bmc
bmc: depth 40

[engines]
prove: abc pdr
prove3: abc pdr
bmc: smtbmc yices

[script]
prove: read_slang -DFORMAL -I. mdc_fsp_seq.v fsp_seq_formal.sv --top fsp_seq_formal
bmc: read_slang -DFORMAL -I. mdc_fsp_seq.v fsp_seq_formal.sv --top fsp_seq_formal
prove3: read_slang -DFORMAL -I. -G NUM_CH=3 mdc_fsp_seq.v fsp_seq_formal.sv --top fsp_seq_formal
prep -top fsp_seq_formal

[files]
../../../rtl/include/mdc_defs.vh
../../../rtl/include/mdc_tset.vh
../../../rtl/include/mdc_regmap.vh
../../../rtl/mdc_fsp_seq.v
fsp_seq_formal.sv
