# ============================================================================
# hazard.sby : hazard tracker keeps every chunk once and in address order
# ============================================================================

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 11
cover: mode cover
cover: depth 16

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -I. mdc_hazard_rdq.v mdc_hazard_wrq.v mdc_hazard.v hazard_formal.sv formal_reset.sv --top hazard_formal
prep -top hazard_formal
flatten
memory_map
techmap
setundef -anyseq
opt_clean

[files]
../../../rtl/include/mdc_defs.vh
../../../rtl/include/mdc_tset.vh
../../../rtl/include/mdc_regmap.vh
../../../rtl/mdc_hazard_rdq.v
../../../rtl/mdc_hazard_wrq.v
../../../rtl/mdc_hazard.v
hazard_formal.sv
../common/formal_reset.sv
