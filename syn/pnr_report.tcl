# Routing and timing check of a routed unit at the slow and fast corners

source $::env(SCRIPTS_DIR)/load.tcl
load_design 5_route.odb 5_route.sdc
set_propagated_clock [all_clocks]

set report [open $::env(MLN_PNR_REPORT) w]
set failures {}

proc section {title} {
  global report
  puts $report ""
  puts $report "== $title"
}

puts $report "Design: $::env(DESIGN_NAME)"
puts $report "Database: $::env(RESULTS_DIR)/5_route.odb"

# Routing
# A signal net with two or more pins and no wire is unrouted. The router's
# own violation count is the last one in its log.
set block [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}

set route_log $::env(LOG_DIR)/5_2_route.log
set violations ""
if {[file exists $route_log]} {
  set handle [open $route_log r]
  foreach line [split [read $handle] "\n"] {
    if {[regexp {Number of violations = ([0-9]+)} $line -> count]} {
      set violations $count
    }
  }
  close $handle
}

section "Routing"
puts $report "instances [llength [$block getInsts]]"
puts $report "nets [llength [$block getNets]]"
puts $report "unrouted nets $unrouted"
if {$violations eq ""} {
  puts $report "router violations unknown (no count in $route_log)"
  lappend failures "router violation count missing"
} else {
  puts $report "router violations $violations"
  if {$violations > 0} {
    lappend failures "router violations"
  }
}
if {$unrouted > 0} {
  lappend failures "unrouted nets"
}

# Parasitics from the routed wires
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)
set spef $::env(RESULTS_DIR)/5_4_mln_report.spef
write_spef $spef
read_spef $spef

# Setup and hold per corner
proc corner_slack {corner delay} {
  set paths [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 100000 \
    -endpoint_path_count 1 -slack_max 0]
  set total 0.0
  foreach path $paths {
    set total [expr {$total + [get_property $path slack]}]
  }
  # One path per path group (clock and asynchronous), so take the least
  set group_worst [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1]
  if {[llength $group_worst] == 0} {
    error "no constrained $delay path at corner $corner"
  }
  set worst [get_property [lindex $group_worst 0] slack]
  foreach path $group_worst {
    set worst [expr {min($worst, [get_property $path slack])}]
  }
  return [list $worst $total [llength $paths]]
}

section "Timing per corner"
puts $report [format "%-7s %12s %12s %9s %12s %12s %9s" corner setup_wns setup_tns failing \
  hold_wns hold_tns failing]
foreach corner $::env(CORNERS) {
  lassign [corner_slack $corner max] setup_wns setup_tns setup_failing
  lassign [corner_slack $corner min] hold_wns hold_tns hold_failing
  puts $report [format "%-7s %12.1f %12.1f %9d %12.1f %12.1f %9d" $corner $setup_wns $setup_tns \
    $setup_failing $hold_wns $hold_tns $hold_failing]
  if {$setup_wns < 0 || $setup_failing > 0} {
    lappend failures "setup at $corner"
  }
  if {$hold_wns < 0 || $hold_failing > 0} {
    lappend failures "hold at $corner"
  }
}

proc worst_path {corner delay} {
  sta::redirect_string_begin
  report_checks -path_delay $delay -scenes $corner -group_path_count 1 -sort_by_slack \
    -fields {fanout cap slew} -digits 1
  return [sta::redirect_string_end]
}

foreach corner $::env(CORNERS) {
  section "Worst setup path: $corner"
  puts $report [worst_path $corner max]
  section "Worst hold path: $corner"
  puts $report [worst_path $corner min]
}

# The port budgets count from the clock at one flop of the unit, so the
# spread of the tree's latency is what they do not see
section "Clock latency"
foreach corner $::env(CORNERS) {
  sta::redirect_string_begin
  report_clock_latency -scenes $corner -digits 1
  puts $report "corner $corner"
  puts $report [sta::redirect_string_end]
}

section "Result"
if {[llength $failures] == 0} {
  puts $report "result: pass"
} else {
  puts $report "result: fail ([join $failures {, }])"
}
close $report
