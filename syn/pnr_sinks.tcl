# ============================================================================
# pnr_sinks.tcl : clock sink latencies of a routed unit
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
load_design 6_final.odb 6_final.sdc
if {![file exists $::env(RESULTS_DIR)/6_final.spef]} {
  puts "pnr error no extracted parasitics"
  exit 1
}
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

# ----------------------------------------------------------------------------
# Earliest and latest rising edge at the sinks
# ----------------------------------------------------------------------------
# Macro clock pins count with their internal latency. The first latency line
# of the report is that of the rising edge.
foreach corner $::env(CORNERS) {
  sta::redirect_string_begin
  report_clock_latency -clocks clk -scenes $corner -include_internal_latency -digits 1
  set report [sta::redirect_string_end]
  if {![regexp -line {^\s*(-?[0-9.]+)\s+(-?[0-9.]+) latency$} $report -> earliest latest]} {
    puts "pnr error no clock latency at $corner"
    exit 1
  }
  puts "pnr sinks $corner $earliest $latest"
}
