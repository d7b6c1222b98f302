# ============================================================================
# mr_ibuf_window_pick.sdc : boundary of mr_ibuf_window_pick
# ============================================================================

source $::env(MR_UNIT_SDC)

# ----------------------------------------------------------------------------
# Request choice
# ----------------------------------------------------------------------------
# No port of this part meets a flop in the cycle. cand comes from the
# candidate choice of mr_ibuf_window_ctrl, win and any go back to its
# request, age, wait and cancel registers, and vc_win and vc_place also
# select the request fields in mr_ibuf_window_entry. Each budget is the
# complement of the one that mr_ibuf_window_ctrl.sdc or
# mr_ibuf_window_entry.sdc sets on the other side.
set cand_pct  0.47
set win_pct   0.10
set place_pct 0.35

# Outputs are captured by a virtual clock with the latency of clk_send, so
# that the receiving part starts exactly where this budget ends.
create_clock -name clk_recv -period $clk_period
set_clock_latency -source $send_latency [get_clocks clk_recv]

set win_ports   [get_ports {win* any vc_win*}]
set place_ports [get_ports vc_place*]

set_input_delay  -max [expr {$clk_period * $cand_pct}]  -clock clk_send [get_ports cand*]
set_output_delay -max [expr {$clk_period * $win_pct}]   -clock clk_recv $win_ports
set_output_delay -max [expr {$clk_period * $place_pct}] -clock clk_recv $place_ports
set_output_delay -min $out_min                          -clock clk_recv [concat $win_ports $place_ports]
