# Layout sign-off checks

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# Check against the constraints of the repository, which a resumed layout may predate
read_sdc $::env(SDC_FILE)
set_propagated_clock [all_clocks]

set failed {}
proc fail {reason} {
  upvar #0 failed failed
  lappend failed $reason
  puts "pnr: FAILED, $reason"
}

# Read the extracted parasitics
set spef $::env(RESULTS_DIR)/6_final.spef
if {[file exists $spef]} {
  read_spef $spef
  set parasitics "extracted (OpenRCX)"
} else {
  fail "no extracted parasitics in $spef"
  estimate_parasitics -global_routing
  set parasitics "global route estimate"
}

# Check that every net is routed
if {![design_is_routed]} {
  fail "unrouted nets"
  set routed no
} else {
  set routed yes
}

# Read the router violation count from the detailed route metrics
set metrics $::env(LOG_DIR)/5_2_route.json
set drc ""
if {[file exists $metrics]} {
  set channel [open $metrics]
  set text [read $channel]
  close $channel
  regexp {"detailedroute__route__drc_errors"\s*:\s*(\d+)} $text -> drc
}
if {$drc eq ""} {
  fail "no router violation count in $metrics"
  set drc unknown
} elseif {$drc > 0} {
  fail "$drc router violations"
}

# Count the cells that carry logic
set block [ord::get_db_block]
set square_microns [expr {pow([$block getDbUnitsPerMicron], 2)}]
set cells 0
set macros 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP"} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set area [expr {double([$master getWidth]) * [$master getHeight] / $square_microns}]
  set cell_area [expr {$cell_area + $area}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $square_microns}]

# Report the worst and total negative slack of each corner
puts "pnr: $::env(DESIGN_NAME): $cells cells, $macros macros, [format %.1f $cell_area] um2 of cells\
  and macros in [format %.1f $core_area] um2 of core, routed $routed, $drc router violations,\
  parasitics $parasitics"
set worst {}
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    set wns [sta::worst_slack -corner $corner $min_max]
    set tns [sta::total_negative_slack -corner $corner $min_max]
    puts [format "pnr: %s %s worst slack %.1f ps, total negative slack %.1f ps" \
      $corner $check $wns $tns]
    lappend worst "${corner}_${check}_wns=[format %.1f $wns]" \
      "${corner}_${check}_tns=[format %.1f $tns]"
    if {$wns < 0} {
      fail "negative $check slack at $corner"
    }
  }
}

# Report recovery and removal at the asynchronous reset pins. A unit with reset flops must have
# these checks, so finding none (a false path on its reset, say) fails too.
set async_pins [all_registers -async_pins]
if {[llength $async_pins]} {
  foreach corner $::env(CORNERS) {
    foreach {check min_max} {recovery max removal min} {
      set paths [find_timing_paths -to $async_pins -path_delay $min_max -corner $corner \
        -sort_by_slack -group_path_count 1]
      if {![llength $paths]} {
        fail "no $check check at $corner on [llength $async_pins] asynchronous pins"
        continue
      }
      set slack [get_property [lindex $paths 0] slack]
      puts [format "pnr: %s %s worst slack %.1f ps on %d asynchronous pins" $corner $check $slack \
        [llength $async_pins]]
      lappend worst "${corner}_${check}_wns=[format %.1f $slack]"
      if {$slack < 0} {
        fail "negative $check slack at $corner"
      }
    }
  }
}
if {[lsort $::env(CORNERS)] ne {BC WC}} {
  fail "corners $::env(CORNERS) are not the slow and fast corners"
}

# Report the electrical rule violations
set slew [sta::max_slew_violation_count]
set capacitance [sta::max_capacitance_violation_count]
puts "pnr: $slew slew and $capacitance capacitance violations"

# Write the summary for the README table
set summary [open $::env(KW_SUMMARY) w]
puts $summary "cells=$cells macros=$macros area_um2=[format %.1f $cell_area]\
  core_um2=[format %.1f $core_area] routed=$routed\
  drc=$drc $worst slew=$slew capacitance=$capacitance failed=[llength $failed]"
close $summary

# Report the worst paths
foreach min_max {max min} {
  report_checks -path_delay $min_max -sort_by_slack -group_path_count 20 -endpoint_path_count 1 \
    -format end
  report_checks -path_delay $min_max -sort_by_slack -group_path_count 3 \
    -format full_clock_expanded -fields {slew cap fanout}
}
if {[llength $failed]} {
  exit 1
}
