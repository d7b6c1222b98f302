# ============================================================================
# mr_ibuf_dispatch.tcl : hold repair limit of mr_ibuf_dispatch
# ============================================================================

# ----------------------------------------------------------------------------
# Clock tree and global routing (OpenROAD, PRE_CTS_TCL, PRE_GLOBAL_ROUTE_TCL)
# ----------------------------------------------------------------------------
# The flit register and the dispatch queue take their inputs through little
# logic and see the clock 62 to 73 ps after the edge at the fast corner, just
# after the hold launch at 65 ps. Their hold buffers come to about a third of
# the instances, past the resizer's default limit of 20 %, so the limit is
# raised.
rename repair_timing_helper repair_timing_flow
proc repair_timing_helper {args} {
  repair_timing_flow {*}$args -max_buffer_percent 100
}
