# ============================================================================
# refresh_age_reset.eqy : age_rank_s2 reset value never observed
# ============================================================================
# Gold is the refresh engine. Gate is the same engine with every age_rank_s2
# register reset to all ones, the fault of mutant M33. Run from the
# repository root:
#   eqy -f -d <build>/eqy/refresh_age_reset dv/formal/eqy/refresh_age_reset.eqy
# Both designs start in their reset state and rst_n stays free, so a reset in
# mid-run is covered. age_rank_s2 and the live_s2 mask that hides it are left
# unmatched, so they are proved inside one partition.

[gold]
read_verilog -I rtl/include rtl/mdc_refresh.v
prep -top mdc_refresh
dffinit -ff $adff Q ARST_VALUE
async2sync

[gate]
read_verilog -I rtl/include rtl/mdc_refresh.v
prep -top mdc_refresh
setparam -set ARST_VALUE 10'b1111111111 t:$adff w:age_rank_s2* %ci1 %i
dffinit -ff $adff Q ARST_VALUE
async2sync

[match mdc_refresh]
gold-nomatch age_rank_s2*
gate-nomatch age_rank_s2*
gold-nomatch live_s2
gate-nomatch live_s2

# Partitions without the unmatched registers are compared cycle by cycle
[strategy sat]
use sat
depth 1

[strategy sby]
use sby
depth 4
engine smtbmc yices
