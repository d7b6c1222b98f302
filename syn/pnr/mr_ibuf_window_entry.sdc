# ============================================================================
# mr_ibuf_window_entry.sdc : boundary of mr_ibuf_window_entry
# ============================================================================

source $::env(MR_UNIT_SDC)

# ----------------------------------------------------------------------------
# Request fields
# ----------------------------------------------------------------------------
# pick_vc and pick_place come from the age pick of mr_ibuf_window_pick late
# in the cycle, and the fields they select go straight to the request
# register of mr_ibuf_window_ctrl. entry_has_alt leaves route_q with no logic
# and starts the cancel choice of mr_ibuf_window_ctrl. Each budget is the
# complement of the one set on the other side.
set alt_pct   0.80
set win_pct   0.90
set place_pct 0.65
set field_pct 0.00

# The request fields are captured by a virtual clock with the latency of
# clk_send, so that mr_ibuf_window_ctrl starts exactly where this budget
# ends.
create_clock -name clk_recv -period $clk_period
set_clock_latency -source $send_latency [get_clocks clk_recv]

set field_ports [get_ports {pick_port* pick_out_vc* pick_length* pick_has_alt pick_order*}]

set_output_delay -max [expr {$clk_period * $alt_pct}]   -clock clk      [get_ports entry_has_alt*]
set_input_delay  -max [expr {$clk_period * $win_pct}]   -clock clk_send [get_ports pick_vc*]
set_input_delay  -max [expr {$clk_period * $place_pct}] -clock clk_send [get_ports pick_place*]
set_output_delay -max [expr {$clk_period * $field_pct}] -clock clk_recv $field_ports
set_output_delay -min $out_min                          -clock clk_recv $field_ports
