# ============================================================================
# mr_ibuf_window_pick.sdc : boundary of mr_ibuf_window_pick
# ============================================================================

source $::env(MR_UNIT_SDC)

# ----------------------------------------------------------------------------
# Request choice
# ----------------------------------------------------------------------------
# The candidates of mr_ibuf_window_ctrl and slot_ok of mr_ibuf_window_count
# end at win_q behind the age pick, so they arrive at the complement of the
# budget that the two senders set. Every output leaves win_q and keeps the
# shared budget, so the budgets of win, any, vc_win and vc_place were
# retired with the registered choice.
set cand_pct 0.47

set_input_delay -max [expr {$clk_period * $cand_pct}] -clock clk_send [get_ports {req_cand* cancel_cand* slot_ok*}]
