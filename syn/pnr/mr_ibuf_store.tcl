# ============================================================================
# mr_ibuf_store.tcl : hold repair limits of mr_ibuf_store
# ============================================================================

# ----------------------------------------------------------------------------
# Clock tree and global routing (OpenROAD, PRE_CTS_TCL, PRE_GLOBAL_ROUTE_TCL)
# ----------------------------------------------------------------------------
# Every input is launched against the small tree of its sender, while the
# flops and RAM macros of this unit sit deep in their own tree. The hold
# buffers on the write data, write enables and read addresses pass the
# resizer's default limit of 20 % of the instances, so the limit is raised.
rename repair_timing_helper repair_timing_flow
proc repair_timing_helper {args} {
  repair_timing_flow {*}$args -max_buffer_percent 100
}

# The resizer puts each hold buffer at the RAM pin it pads. Those pins face
# the 4 um channels between macros, which hold no rows, and the macros stand
# in walls of up to 71 um, so the legalizer may move a cell by up to 80 um
# instead of the default 27 um.
rename detailed_placement detailed_placement_flow
proc detailed_placement {args} {
  detailed_placement_flow -max_displacement {80 80} {*}$args
}
