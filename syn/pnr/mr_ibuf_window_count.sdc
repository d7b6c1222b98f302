# ============================================================================
# mr_ibuf_window_count.sdc : boundary of mr_ibuf_window_count
# ============================================================================

source $::env(MR_UNIT_SDC)

# ----------------------------------------------------------------------------
# Count rule
# ----------------------------------------------------------------------------
# slot_ok ends at win_q in mr_ibuf_window_pick behind its age pick, as the
# candidates of mr_ibuf_window_ctrl do, so it gets the complement of the
# budget that mr_ibuf_window_pick.sdc sets on it.
set cand_pct 0.53

# slot_ok is captured by a virtual clock with the latency of clk_send, so
# that mr_ibuf_window_pick starts exactly where this budget ends.
create_clock -name clk_recv -period $clk_period
set_clock_latency -source $send_latency [get_clocks clk_recv]

set_output_delay -max [expr {$clk_period * $cand_pct}] -clock clk_recv [get_ports slot_ok*]
set_output_delay -min $out_min                         -clock clk_recv [get_ports slot_ok*]
