# ============================================================================
# elab.ys : whole-design elaboration checks
# ============================================================================
# Fails on a latch, a combinational loop, an undriven net or a net with more
# than one driver anywhere in mdc_top.

read_slang -I rtl/include -f rtl/mdc.f --top mdc_top
hierarchy -check -top mdc_top
proc
flatten
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$_DLATCH_*
check -assert -initdrv
