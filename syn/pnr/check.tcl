# sign-off of one routed unit at both corners
source $::env(SCRIPTS_DIR)/load.tcl

proc fail {message} {
  puts "pnr-check: $message"
  incr ::failures
}

set failures 0
foreach file {6_final.odb 6_final.sdc 6_final.spef} {
  if {![file exists $::env(RESULTS_DIR)/$file]} {
    puts "pnr-check: missing $::env(RESULTS_DIR)/$file"
    exit 1
  }
}

load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# routing
if {![design_is_routed]} {
  fail "unrouted nets"
}
set route_metrics $::env(LOG_DIR)/5_2_route.json
if {![file exists $route_metrics]} {
  fail "missing $route_metrics"
} else {
  set stream [open $route_metrics]
  set text [read $stream]
  close $stream
  if {![regexp {"detailedroute__route__drc_errors"\s*:\s*(\d+)} $text -> drc_errors]} {
    fail "no router DRC count in $route_metrics"
  } else {
    puts "pnr-check: router_drc_violations=$drc_errors"
    if {$drc_errors > 0} {
      fail "$drc_errors router DRC violations"
    }
  }
}

# setup and hold slack at every corner
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    set slack [worst_slack -corner $corner $min_max]
    puts [format "pnr-check: corner=%s %s_worst_slack_ps=%.1f" $corner $check $slack]
    if {$slack < 0} {
      fail "negative $check slack at corner $corner"
    }
  }
}

if {$failures > 0} {
  exit 1
}
puts "pnr-check: pass"
