# ============================================================================
# mr_ibuf_window_ctrl.sdc : boundary of mr_ibuf_window_ctrl
# ============================================================================

source $::env(MR_UNIT_SDC)

# ----------------------------------------------------------------------------
# Request choice
# ----------------------------------------------------------------------------
# pick_cand goes through the age pick of mr_ibuf_window_pick, whose choice
# comes back to the request, age, wait and cancel registers in the same
# cycle, and the request fields of the winner are read in
# mr_ibuf_window_entry on the way. Each budget is the complement of the one
# that mr_ibuf_window_pick.sdc or mr_ibuf_window_entry.sdc sets on the other
# side. entry_has_alt is a bit of route_q and gets an early budget, because
# the cancel candidates of all 64 entries are reduced and fanned out again
# before pick_cand. The request fields land at the next clock edge, and the
# request register takes them behind the insertion delay of this unit's
# tree.
set alt_pct   0.20
set cand_pct  0.53
set win_pct   0.90
set place_pct 0.65
set field_pct 1.00

# pick_cand is captured by a virtual clock with the latency of clk_send, so
# that mr_ibuf_window_pick starts exactly where this budget ends.
create_clock -name clk_recv -period $clk_period
set_clock_latency -source $send_latency [get_clocks clk_recv]

set cand_ports  [get_ports pick_cand*]
set win_ports   [get_ports {pick_win* pick_any pick_vc*}]
set field_ports [get_ports {pick_port* pick_out_vc* pick_length* pick_has_alt pick_order*}]

set_input_delay  -max [expr {$clk_period * $alt_pct}]   -clock clk_send [get_ports entry_has_alt*]
set_output_delay -max [expr {$clk_period * $cand_pct}]  -clock clk_recv $cand_ports
set_output_delay -min $out_min                          -clock clk_recv $cand_ports
set_input_delay  -max [expr {$clk_period * $win_pct}]   -clock clk_send $win_ports
set_input_delay  -max [expr {$clk_period * $place_pct}] -clock clk_send [get_ports pick_place*]
set_input_delay  -max [expr {$clk_period * $field_pct}] -clock clk_send $field_ports
