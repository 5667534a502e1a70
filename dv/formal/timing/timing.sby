# ============================================================================
# timing.sby : no command released early, bank timing engine
# ============================================================================

[tasks]
act
pre
col
ref
pwr
pwr4
sre
bmc
swap

[options]
act:  mode prove
pre:  mode prove
col:  mode prove
ref:  mode prove
pwr:  mode prove
pwr4: mode prove
sre:  mode prove
bmc:  mode bmc
bmc:  depth 16
swap: mode cover
swap: depth 12

[engines]
act:  abc pdr
pre:  abc pdr
col:  abc pdr
ref:  abc pdr
pwr:  abc pdr
pwr4: abc pdr
sre:  abc pdr
bmc:  abc bmc3
swap: smtbmc yices

[script]
act:  read_slang -I. -G CNT_W=3 -G GROUP=1 -G SWAP=1 mdc_timing_cnt.v mdc_timing_derive.v mdc_timing_faw.v mdc_timing_slot.v mdc_timing_mask.v mdc_timing_chan.v mdc_timing_bank.v mdc_timing.v timing_formal_since.sv timing_formal.sv formal_reset.sv --top timing_formal
pre:  read_slang -I. -G CNT_W=3 -G GROUP=5 -G SWAP=1 mdc_timing_cnt.v mdc_timing_derive.v mdc_timing_faw.v mdc_timing_slot.v mdc_timing_mask.v mdc_timing_chan.v mdc_timing_bank.v mdc_timing.v timing_formal_since.sv timing_formal.sv formal_reset.sv --top timing_formal
col:  read_slang -I. -G CNT_W=3 -G GROUP=2 -G SWAP=1 mdc_timing_cnt.v mdc_timing_derive.v mdc_timing_faw.v mdc_timing_slot.v mdc_timing_mask.v mdc_timing_chan.v mdc_timing_bank.v mdc_timing.v timing_formal_since.sv timing_formal.sv formal_reset.sv --top timing_formal
ref:  read_slang -I. -G CNT_W=3 -G GROUP=3 -G SWAP=1 mdc_timing_cnt.v mdc_timing_derive.v mdc_timing_faw.v mdc_timing_slot.v mdc_timing_mask.v mdc_timing_chan.v mdc_timing_bank.v mdc_timing.v timing_formal_since.sv timing_formal.sv formal_reset.sv --top timing_formal
pwr:  read_slang -I. -G CNT_W=3 -G GROUP=4 -G SWAP=1 mdc_timing_cnt.v mdc_timing_derive.v mdc_timing_faw.v mdc_timing_slot.v mdc_timing_mask.v mdc_timing_chan.v mdc_timing_bank.v mdc_timing.v timing_formal_since.sv timing_formal.sv formal_reset.sv --top timing_formal
pwr4: read_slang -I. -G CNT_W=4 -G GROUP=4 -G SWAP=1 mdc_timing_cnt.v mdc_timing_derive.v mdc_timing_faw.v mdc_timing_slot.v mdc_timing_mask.v mdc_timing_chan.v mdc_timing_bank.v mdc_timing.v timing_formal_since.sv timing_formal.sv formal_reset.sv --top timing_formal
sre:  read_slang -I. -G CNT_W=3 -G GROUP=6 -G SWAP=1 mdc_timing_cnt.v mdc_timing_derive.v mdc_timing_faw.v mdc_timing_slot.v mdc_timing_mask.v mdc_timing_chan.v mdc_timing_bank.v mdc_timing.v timing_formal_since.sv timing_formal.sv formal_reset.sv --top timing_formal
bmc:  read_slang -I. -G CNT_W=3 -G GROUP=0 -G SWAP=1 mdc_timing_cnt.v mdc_timing_derive.v mdc_timing_faw.v mdc_timing_slot.v mdc_timing_mask.v mdc_timing_chan.v mdc_timing_bank.v mdc_timing.v timing_formal_since.sv timing_formal.sv formal_reset.sv --top timing_formal
swap: read_slang -I. -G CNT_W=3 -G GROUP=1 -G COVER=1 -G SWAP=1 mdc_timing_cnt.v mdc_timing_derive.v mdc_timing_faw.v mdc_timing_slot.v mdc_timing_mask.v mdc_timing_chan.v mdc_timing_bank.v mdc_timing.v timing_formal_since.sv timing_formal.sv formal_reset.sv --top timing_formal
prep -top timing_formal

[files]
../../../rtl/include/mdc_defs.vh
../../../rtl/include/mdc_tset.vh
../../../rtl/include/mdc_timing.vh
../../../rtl/mdc_timing_cnt.v
../../../rtl/mdc_timing_derive.v
../../../rtl/mdc_timing_faw.v
../../../rtl/mdc_timing_slot.v
../../../rtl/mdc_timing_mask.v
../../../rtl/mdc_timing_chan.v
../../../rtl/mdc_timing_bank.v
../../../rtl/mdc_timing.v
timing_formal_since.sv
timing_formal.sv
../common/formal_reset.sv
