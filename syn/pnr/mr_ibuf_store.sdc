# ============================================================================
# mr_ibuf_store.sdc : boundary of mr_ibuf_store
# ============================================================================

source $::env(MR_UNIT_SDC)

# ----------------------------------------------------------------------------
# Sending unit
# ----------------------------------------------------------------------------
# The 24 RAM macros give this unit a 149 um die and a tree whose sinks lie at
# about 200 to 330 ps at the fast corner and 280 to 420 ps at the slow corner.
# Setup launches the inputs at 190 ps instead of 70 ps, so the input paths
# lose 120 ps of setup slack against a later sender. Hold keeps the launch of
# the shared SDC, because the senders (mr_rx and mr_ibuf_dispatch) have their
# own small trees, and the hold repair of this unit pads its inputs.
set send_latency_store 190

set_clock_latency -source -max $send_latency_store [get_clocks clk_send]
