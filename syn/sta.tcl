# Pre-placement timing at the slow corner

set unit $::env(KW_UNIT)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach group {AO INVBUF OA SEQ SIMPLE} {
  foreach lib [glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*] {
    read_liberty $lib
  }
}
read_liberty $lib_dir/fakeregfile_128x64.lib

read_verilog $::env(KW_NETLIST)
link_design $unit
read_sdc $::env(KW_ROOT)/syn/kw.sdc

# Before placement the reset net is unbuffered, so only data pins and outputs are timed
set_false_path -to [all_registers -async_pins]

set report $::env(KW_REPORT)
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -fields {fanout} \
  -digits 1 > $report
report_checks -path_delay max -format end -group_path_count 200 >> $report

# Count flops and RAM tiles
set flops 0
set tiles 0
foreach cell [get_cells *] {
  set ref [get_property $cell ref_name]
  if {[string match fakeregfile* $ref]} {
    incr tiles
  } elseif {[string match *DFF* $ref]} {
    incr flops
  }
}

set wns [sta::time_sta_ui [sta::worst_slack_cmd max]]
set tns [sta::time_sta_ui [sta::total_negative_slack_cmd max]]
puts [format "synth: worst setup slack %.1f ps, total negative slack %.1f ps at 2780 ps, slow corner" \
  $wns $tns]
puts "synth: $flops flops, $tiles RAM tiles"

# Endpoints by name: register data pins and the input pins of the RAM tiles
set endpoints {}
foreach pin [all_registers -data_pins] {
  lappend endpoints [get_full_name $pin] $pin
}
foreach cell [get_cells *] {
  if {[string match fakeregfile* [get_property $cell ref_name]]} {
    foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
      if {![string match *clk [get_property $pin lib_pin_name]]} {
        lappend endpoints [get_full_name $pin] $pin
      }
    }
  }
}

# Worst path of one group, as slack in ps and endpoint, or an empty list
proc kw_worst {args} {
  set worst {}
  foreach path_end [find_timing_paths -path_delay max -group_path_count 1 -endpoint_path_count 1 \
                      -unique_paths_to_endpoint {*}$args] {
    set slack [sta::time_sta_ui [$path_end slack]]
    if {$worst eq "" || $slack < [lindex $worst 0]} {
      set worst [list $slack [get_full_name [$path_end pin]]]
    }
  }
  return $worst
}

# Write one line per group and stop on a group that matches nothing or has no timed path
set failed 0
set stages [open $::env(KW_STAGES) w]

proc kw_group {channel name selection} {
  upvar failed failed
  if {[llength [lindex $selection 1]] == 0} {
    puts "synth: FAILED, group $name matches no endpoint"
    set failed 1
    return
  }
  set worst [kw_worst {*}$selection]
  if {$worst eq ""} {
    puts "synth: FAILED, group $name has no timed path"
    set failed 1
    return
  }
  puts $channel [format "%s %.1f %s" $name {*}$worst]
  puts [format "synth: %-16s %8.1f ps at %s" $name {*}$worst]
}

source $::env(KW_ROOT)/syn/stages.tcl
foreach {edge map_unit registers ports} $kw_stage_map {
  if {$map_unit ne $unit} {
    continue
  }
  foreach pattern $registers {
    set pins {}
    foreach {name pin} $endpoints {
      if {[string match $pattern $name]} {
        lappend pins $pin
      }
    }
    kw_group $stages "$edge $pattern" [list -to $pins]
  }
  foreach pattern $ports {
    kw_group $stages "$edge out:$pattern" [list -to [get_ports -quiet $pattern]]
  }
}
foreach {crossing map_unit direction ports} $kw_crossing_map {
  if {$map_unit ne $unit} {
    continue
  }
  foreach pattern $ports {
    set side [expr {$direction eq "to" ? "out" : "in"}]
    kw_group $stages "$crossing $side:$pattern" [list -$direction [get_ports -quiet $pattern]]
  }
}

# Every path of the unit
puts $stages [format "all %.1f -" $wns]
close $stages
if {$failed} {
  exit 1
}
