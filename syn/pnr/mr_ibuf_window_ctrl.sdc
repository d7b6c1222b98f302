# ============================================================================
# mr_ibuf_window_ctrl.sdc : boundary of mr_ibuf_window_ctrl
# ============================================================================

source $::env(MR_UNIT_SDC)

# ----------------------------------------------------------------------------
# Request choice
# ----------------------------------------------------------------------------
# req_cand and cancel_cand end at win_q in mr_ibuf_window_pick behind its age
# pick, so they get the complement of the budget that
# mr_ibuf_window_pick.sdc sets on cand. entry_has_alt is a bit of route_q and
# gets an early budget, because the cancel candidates of all 64 entries are
# reduced and fanned out again before cancel_cand. The budgets of the
# winner, its place and the request fields were retired with the registered
# choice. The winner now leaves win_q and the fields end at the request
# register, so those ports start or end at a flop and take the shared
# budget.
set alt_pct  0.20
set cand_pct 0.53

# The candidates are captured by a virtual clock with the latency of
# clk_send, so that mr_ibuf_window_pick starts exactly where this budget ends.
create_clock -name clk_recv -period $clk_period
set_clock_latency -source $send_latency [get_clocks clk_recv]

set cand_ports [get_ports {req_cand* cancel_cand*}]

set_input_delay  -max [expr {$clk_period * $alt_pct}]  -clock clk_send [get_ports entry_has_alt*]
set_output_delay -max [expr {$clk_period * $cand_pct}] -clock clk_recv $cand_ports
set_output_delay -min $out_min                         -clock clk_recv $cand_ports
