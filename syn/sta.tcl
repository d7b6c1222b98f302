# ============================================================================
# sta.tcl : slow-corner timing of one synthesized unit
# ============================================================================

foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design $::env(UNIT)
read_sdc $::env(STA_SDC)

# Flops are named by their register, with a suffix from the mapping.
proc point_name {pin} {
  set name [get_full_name $pin]
  if {[get_ports -quiet $name] ne ""} {
    return $name
  }
  set inst [get_cells -of_objects $pin]
  set cell [get_property $inst ref_name]
  if {[string match DFF* $cell]} {
    regsub {\$_[A-Z0-9_]+_$} [get_full_name $inst] "" register
    return $register
  }
  return "$name ($cell)"
}

# ----------------------------------------------------------------------------
# Summary lines
# ----------------------------------------------------------------------------
puts "sta setup_slack [format %.1f [worst_slack -max]]"
puts "sta hold_slack [format %.1f [worst_slack -min]]"
puts "sta setup_tns [format %.1f [total_negative_slack -max]]"

# A path lists its pins from the endpoint back to the startpoint.
set worst [lindex [find_timing_paths -path_delay max -group_path_count 1] 0]
set pins [[$worst path] pins]
puts "sta start [point_name [lindex $pins end]]"
puts "sta end [point_name [lindex $pins 0]]"

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
puts "sta section setup_path"
report_checks -path_delay max -format full -fields {fanout cap slew net} -digits 1
puts "sta section hold_path"
report_checks -path_delay min -format full -digits 1
puts "sta section endpoints"
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -format end -digits 1
puts "sta section checks"
check_setup -verbose
puts "sta section end"

# ----------------------------------------------------------------------------
# Timing model
# ----------------------------------------------------------------------------
# Written after the reports, so that its messages stay out of the checks.
if {[info exists ::env(STA_MODEL)] && $::env(STA_MODEL) ne ""} {
  write_timing_model -library_name $::env(UNIT) -cell_name $::env(UNIT) $::env(STA_MODEL)
}
