# ============================================================================
# pnr_check.tcl : routed unit figures at both corners
# ============================================================================

set results $::env(RESULTS_DIR)
set reports $::env(REPORTS_DIR)

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach lib $::env([string toupper $corner]_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}
read_db $results/6_final.odb
read_sdc $results/6_final.sdc

# The extracted SPEF is used at both corners. Without it the figures would
# come from wire estimates, so a missing file stops the check.
if {![file exists $results/6_final.spef]} {
  puts "pnr error no extracted parasitics"
  exit 1
}
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]

set block [ord::get_db_block]

# ----------------------------------------------------------------------------
# Routing
# ----------------------------------------------------------------------------
# A net with two or more connections must carry wire.
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  set terms [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$terms > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
    if {$unrouted <= 10} {
      puts "pnr unrouted_net [$net getName]"
    }
  }
}
puts "pnr unrouted $unrouted"

# ----------------------------------------------------------------------------
# Cells and area
# ----------------------------------------------------------------------------
# Fill, decap and tap cells have no signal pins and are left out.
proc is_logic {master} {
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ni {POWER GROUND}} {
      return 1
    }
  }
  return 0
}

set cells  0
set macros 0
set area   0.0
set dbu    [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![is_logic $master]} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]
set die [$block getDieArea]

puts "pnr cells $cells"
puts "pnr macros $macros"
puts "pnr area [format %.1f $area]"
puts "pnr die [format {%.1f x %.1f} [expr {double([$die dx]) / $dbu}] [expr {double([$die dy]) / $dbu}]]"
puts "pnr utilization [format %.1f [expr {100.0 * $area / $core_area}]]"

# ----------------------------------------------------------------------------
# Timing
# ----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  puts "pnr setup_slack $corner [format %.1f [worst_slack -corner $corner -max]]"
  puts "pnr hold_slack $corner [format %.1f [worst_slack -corner $corner -min]]"
}

puts "pnr section setup_path"
report_checks -corner WC -path_delay max -format full_clock_expanded -fields {fanout cap slew net} -digits 1
puts "pnr section hold_path"
report_checks -corner BC -path_delay min -format full_clock_expanded -fields {fanout cap slew net} -digits 1
puts "pnr section setup_endpoints"
report_checks -corner WC -path_delay max -group_path_count 20 -endpoint_path_count 1 -format end -digits 1
puts "pnr section checks"
check_setup -verbose
puts "pnr section end"
