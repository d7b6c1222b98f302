# M34 resets prev_valid_q high. Its only effect is on the hit flags of the
# first cycle after reset, when every lane is still empty, so the waiting
# term is unchanged. The hit flags and the registers they come from are kept
# out of the match so that the reset is followed through them.

[gold]
read_slang -DMR_TILE_DIM=2 gold/rtl/mr_pkg.sv gold/rtl/mr_col_load.sv gold/formal/mutants/col_load_env.sv --top col_load_env
prep -top col_load_env
memory_map
opt_clean

[gate]
read_slang -DMR_TILE_DIM=2 gold/rtl/mr_pkg.sv gate/rtl/mr_col_load.sv gold/formal/mutants/col_load_env.sv --top col_load_env
prep -top col_load_env
memory_map
opt_clean

[match *]
gold-nomatch *prev_valid_q*
gate-nomatch *prev_valid_q*
gold-nomatch *lane_q*
gate-nomatch *lane_q*
gold-nomatch *hit*
gate-nomatch *hit*

[collect *]
group *

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
