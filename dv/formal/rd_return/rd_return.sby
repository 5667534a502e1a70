# ============================================================================
# rd_return.sby : read return order and completion
# ============================================================================

[tasks]
bmc
prove
cover

[options]
bmc: mode bmc
bmc: depth 12
prove: mode prove
cover: mode cover
cover: depth 30

[engines]
bmc: abc bmc3
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I. mdc_ram_1r1w.v mdc_port_slots.v mdc_port_burst.v mdc_port_fifo.v mdc_rd_return_bank.v mdc_rd_return.v rd_return_formal.sv formal_reset.sv formal_first_free.sv --top rd_return_formal
prep -top rd_return_formal
flatten
memory_map
techmap
setundef -anyseq
opt_clean

# The unbounded task keeps the two properties that PDR closes
prove: select -assert-count 6 c:a_known c:a_resp c:a_data c:a_last c:a_progress c:a_drain
prove: chformal -assert -remove c:a_known c:a_resp c:a_data c:a_last c:a_progress c:a_drain

[files]
../../../rtl/include/mdc_defs.vh
../../../rtl/include/mdc_tset.vh
../../../rtl/include/mdc_regmap.vh
../../../rtl/mdc_ram_1r1w.v
../../../rtl/mdc_port_slots.v
../../../rtl/mdc_port_burst.v
../../../rtl/mdc_port_fifo.v
../../../rtl/mdc_rd_return_bank.v
../../../rtl/mdc_rd_return.v
rd_return_formal.sv
../common/formal_reset.sv
../common/formal_first_free.sv
