# M04 sets enter_fresh in every cycle, not only when a fill enters the
# window. The window reads it only in enter_routed && enter_fresh, and
# enter_routed is set by a fill alone, so the window sees no change. The
# proof covers mr_ibuf_route and mr_ibuf_window wired as in mr_ibuf, with
# enter_fresh itself left out of the match.

[gold]
read_slang -DMR_TILE_DIM=2 gold/rtl/mr_pkg.sv gold/rtl/if/mr_wr_if.sv gold/rtl/if/mr_rtreq_if.sv gold/rtl/if/mr_rtres_if.sv gold/rtl/if/mr_rtcand_if.sv gold/rtl/if/mr_rtsel_if.sv gold/rtl/if/mr_row_if.sv gold/rtl/if/mr_col_if.sv gold/rtl/if/mr_credit_if.sv gold/rtl/if/mr_out_if.sv gold/rtl/if/mr_crret_if.sv gold/rtl/if/mr_cfg_if.sv gold/rtl/if/mr_cong_if.sv gold/rtl/mem/mr_ram_1r1w.sv gold/rtl/mr_ibuf_route.sv gold/rtl/mr_ibuf_window.sv gold/formal/mutants/ibuf_fill_env.sv --top ibuf_fill_env
prep -top ibuf_fill_env
memory_map
opt_clean

[gate]
read_slang -DMR_TILE_DIM=2 gold/rtl/mr_pkg.sv gold/rtl/if/mr_wr_if.sv gold/rtl/if/mr_rtreq_if.sv gold/rtl/if/mr_rtres_if.sv gold/rtl/if/mr_rtcand_if.sv gold/rtl/if/mr_rtsel_if.sv gold/rtl/if/mr_row_if.sv gold/rtl/if/mr_col_if.sv gold/rtl/if/mr_credit_if.sv gold/rtl/if/mr_out_if.sv gold/rtl/if/mr_crret_if.sv gold/rtl/if/mr_cfg_if.sv gold/rtl/if/mr_cong_if.sv gold/rtl/mem/mr_ram_1r1w.sv gate/rtl/mr_ibuf_route.sv gold/rtl/mr_ibuf_window.sv gold/formal/mutants/ibuf_fill_env.sv --top ibuf_fill_env
prep -top ibuf_fill_env
memory_map
opt_clean

[match *]
gold-nomatch *enter_fresh*
gate-nomatch *enter_fresh*

[collect *]
group *

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
