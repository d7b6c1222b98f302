# ============================================================================
# mr_ibuf_window_entry.sdc : boundary of mr_ibuf_window_entry
# ============================================================================

source $::env(MR_UNIT_SDC)

# ----------------------------------------------------------------------------
# Cancel choice
# ----------------------------------------------------------------------------
# entry_has_alt leaves route_q with no logic and starts the cancel choice of
# mr_ibuf_window_ctrl, which takes the early budget of its complement. The
# budgets of pick_vc, pick_place and the request fields were retired with
# the registered choice, because the fields are now read at win_q, a flop of
# mr_ibuf_window_pick, and end at the request register.
set alt_pct 0.80

set_output_delay -max [expr {$clk_period * $alt_pct}] -clock clk [get_ports entry_has_alt*]
