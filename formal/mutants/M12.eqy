# M12 resets s1_two_ok_q high. Stage 2 reads it only through fit_two, for a
# VC whose stage 1 entry is valid, and s1_valid_q is reset low in the same
# cycle, so no grant or charge changes. Both registers and fit_two are kept
# out of the match so that the reset is followed through them.

[gold]
read_slang -DMR_TILE_DIM=2 gold/rtl/mr_pkg.sv gold/rtl/mr_col_arb.sv gold/rtl/mr_col_alloc.sv --top mr_col_alloc
prep -top mr_col_alloc
memory_map
opt_clean

[gate]
read_slang -DMR_TILE_DIM=2 gold/rtl/mr_pkg.sv gold/rtl/mr_col_arb.sv gate/rtl/mr_col_alloc.sv --top mr_col_alloc
prep -top mr_col_alloc
memory_map
opt_clean

[match *]
gold-nomatch s1_two_ok_q*
gate-nomatch s1_two_ok_q*
gold-nomatch s1_valid_q*
gate-nomatch s1_valid_q*
gold-nomatch fit_two*
gate-nomatch fit_two*

[collect *]
group *

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
