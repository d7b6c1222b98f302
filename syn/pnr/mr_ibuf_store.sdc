# ============================================================================
# mr_ibuf_store.sdc : boundary of mr_ibuf_store
# ============================================================================

source $::env(MR_UNIT_SDC)

# ----------------------------------------------------------------------------
# Sending unit
# ----------------------------------------------------------------------------
# The 24 RAM macros give this unit a deep tree of its own, so its inputs are
# timed against the trees of their senders (mr_rx and mr_ibuf_dispatch).
# Setup launches the inputs at 190 ps, after the latest sink of either sender
# at the slow corner, and the input paths lose 120 ps of setup slack against
# the shared SDC. Hold keeps the launch of the shared SDC, and the hold repair
# of this unit pads its inputs.
set send_latency_store 190

set_clock_latency -source -max $send_latency_store [get_clocks clk_send]
