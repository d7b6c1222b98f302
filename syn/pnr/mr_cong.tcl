# ============================================================================
# mr_cong.tcl : kept row copies and hold repair limit
# ============================================================================

# ----------------------------------------------------------------------------
# Synthesis (Yosys, SYNTH_CANONICALIZE_TCL)
# ----------------------------------------------------------------------------
# The row copies of the metrics, field and busy flags hold equal values, and
# opt_merge would fold each set into one bank that drives every row. Their
# flops are marked to keep one bank per tile row, as the core places them.
if {[info commands ord::get_db_block] eq ""} {
  foreach copy {row_metric_q row_field_q row_busy_q} {
    select -assert-min 1 w:$copy %ci1 t:*dff %i
    setattr -set keep 1 w:$copy %ci1 t:*dff %i
  }
  return
}

# ----------------------------------------------------------------------------
# Clock tree (OpenROAD, PRE_CTS_TCL)
# ----------------------------------------------------------------------------
# The 4,768 flops take a tree of six to seven levels, which reaches the 624
# flops fed straight from an input far later than the shared boundary's
# input hold time. The hold buffers they need pass the resizer's default
# limit of 20 % of the instances, so the limit is raised for this step.
rename repair_timing_helper repair_timing_flow
proc repair_timing_helper {args} {
  repair_timing_flow {*}$args -max_buffer_percent 60
}
