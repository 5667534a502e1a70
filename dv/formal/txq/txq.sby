# ============================================================================
# txq.sby : transaction queue keeps every chunk once and in address order
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I. mdc_txq.v txq_formal.sv formal_reset.sv formal_first_free.sv --top txq_formal
prep -top txq_formal
flatten
memory_map
techmap
setundef -anyseq
opt_clean

[files]
../../../rtl/include/mdc_defs.vh
../../../rtl/include/mdc_tset.vh
../../../rtl/include/mdc_regmap.vh
../../../rtl/mdc_txq.v
txq_formal.sv
../common/formal_reset.sv
../common/formal_first_free.sv
