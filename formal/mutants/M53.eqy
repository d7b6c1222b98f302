# M53 sets gnt_drop_q on entry to the window. Every read of gnt_drop_q is
# qualified by granted_q, which is cleared in the same cycle and is set only
# together with a fresh gnt_drop_q, so no output changes. Both registers are
# kept out of the match so that the value is followed through granted_q.
# PDR is used because the stale bit of an entry without a grant can stay
# unread for any number of cycles, which no induction depth covers.

[gold]
read_slang -DMR_TILE_DIM=2 gold/rtl/mr_pkg.sv gold/rtl/mr_age_arb.sv gold/rtl/mr_ibuf_room.sv gold/rtl/mr_ibuf_window_count.sv gold/rtl/mr_ibuf_window_pick.sv gold/rtl/mr_ibuf_window_send.sv gold/rtl/mr_ibuf_window.sv --top mr_ibuf_window
prep -top mr_ibuf_window
memory_map
opt_clean

[gate]
read_slang -DMR_TILE_DIM=2 gold/rtl/mr_pkg.sv gold/rtl/mr_age_arb.sv gold/rtl/mr_ibuf_room.sv gold/rtl/mr_ibuf_window_count.sv gold/rtl/mr_ibuf_window_pick.sv gold/rtl/mr_ibuf_window_send.sv gate/rtl/mr_ibuf_window.sv --top mr_ibuf_window
prep -top mr_ibuf_window
memory_map
opt_clean

[match *]
gold-nomatch gnt_drop_q*
gate-nomatch gnt_drop_q*
gold-nomatch granted_q*
gate-nomatch granted_q*

[collect *]
group *

[strategy sby]
use sby
engine abc pdr
