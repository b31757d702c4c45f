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

# Fan-out of every driver
# The buffering of ABC splits every net into trees of at most 10 loads, so the loads of a flop,
# input port or gate are counted through the buffers and inverters below it, to the first pin of
# another cell or an output port. Clock and asynchronous set and reset pins are left to clock tree
# synthesis and the reset buffering of layout, and tie cells to the tie repair of the floorplan, so
# they are counted apart. Drivers of more than 10 loads are written to KW_FANOUT.
set fanout_floor 10
set clock_and_reset_pins {CLK SETN RESETN rclk wclk}

proc kw_is_tree_cell {cell} {
  return [expr {[$cell is_buffer] || [$cell is_inverter]}]
}

# Count the data and the clock or reset loads of a driver pin
proc kw_loads {driver} {
  set data 0
  set other 0
  set iterator [$driver connected_pin_iterator]
  while {[$iterator has_next]} {
    set pin [$iterator next]
    if {$pin eq $driver || ![$pin is_load]} {
      continue
    }
    if {[$pin is_top_level_port]} {
      incr data
      continue
    }
    set instance [$pin instance]
    set cell [$instance liberty_cell]
    if {[kw_is_tree_cell $cell]} {
      lassign [kw_loads [kw_output $instance]] tree_data tree_other
      incr data $tree_data
      incr other $tree_other
    } elseif {[lsearch -exact $::clock_and_reset_pins [$pin port_name]] >= 0} {
      incr other
    } else {
      incr data
    }
  }
  $iterator finish
  return [list $data $other]
}

# Find the output pin of a buffer or inverter
proc kw_output {instance} {
  set iterator [$instance pin_iterator]
  set output ""
  while {[$iterator has_next]} {
    set pin [$iterator next]
    if {[$pin is_driver]} {
      set output $pin
      break
    }
  }
  $iterator finish
  return $output
}

# Signal of a flop, RAM pin or port: its name without bus or generate indices and cell suffix
proc kw_signal {name} {
  regsub {\$_[^/]*} $name {} name
  regsub -all {\[[0-9]+\]} $name {} name
  return $name
}

# Flops, latches, clock gates and RAM tiles start a cone
proc kw_is_start_cell {cell_name} {
  return [regexp {^(DFF|SDF|DHL|DLL|ICG|fakeregfile)} $cell_name]
}

# Synthesis names some flops itself (_123_), and ABC names no gate after the RTL
proc kw_is_anonymous {name} {
  return [regexp {(^|\.)_[0-9]+_(\[[0-9]+\])*(\$_[^.]*)?$} $name]
}

# Signal of a gate or of a flop that synthesis named: the signals of the flops, RAM outputs and
# input ports that reach it through gates and such flops, without clock and reset pins. Each
# instance is visited once, depth first, and the sets of names are shared.
set kw_sets [dict create {} 0]
set kw_set_names [list {}]
set kw_unions [dict create]
set kw_cones [dict create]

# Number each distinct set of names
proc kw_set_id {names} {
  if {![dict exists $::kw_sets $names]} {
    dict set ::kw_sets $names [llength $::kw_set_names]
    lappend ::kw_set_names $names
  }
  return [dict get $::kw_sets $names]
}

# Join two sets of names once and keep the result
proc kw_union {first second} {
  if {$first == $second || $second == 0} {
    return $first
  }
  if {$first == 0} {
    return $second
  }
  set key [expr {$first < $second ? "$first,$second" : "$second,$first"}]
  if {![dict exists $::kw_unions $key]} {
    dict set ::kw_unions $key [kw_set_id [lsort -unique [concat [lindex $::kw_set_names $first] \
      [lindex $::kw_set_names $second]]]]
  }
  return [dict get $::kw_unions $key]
}

# Collect the named sources of one instance and the instances to look through
proc kw_inputs {instance} {
  set leaves 0
  set through {}
  set inputs [$instance pin_iterator]
  while {[$inputs has_next]} {
    set input [$inputs next]
    if {![$input is_load] || [lsearch -exact $::clock_and_reset_pins [$input port_name]] >= 0} {
      continue
    }
    set connected [$input connected_pin_iterator]
    while {[$connected has_next]} {
      set driver [$connected next]
      if {![$driver is_driver]} {
        continue
      }
      if {[$driver is_top_level_port]} {
        set leaves [kw_union $leaves [kw_set_id [list [kw_signal [get_full_name $driver]]]]]
        continue
      }
      set source [$driver instance]
      set cell_name [[$source liberty_cell] name]
      if {[string match TIE* $cell_name]} {
        continue
      } elseif {[string match fakeregfile* $cell_name]} {
        set leaves [kw_union $leaves [kw_set_id [list [kw_signal [get_full_name $driver]]]]]
      } elseif {[kw_is_start_cell $cell_name] && ![kw_is_anonymous [get_full_name $source]]} {
        set leaves [kw_union $leaves [kw_set_id [list [kw_signal [get_full_name $source]]]]]
      } else {
        lappend through $source
      }
    }
    $connected finish
  }
  $inputs finish
  return [list $leaves $through]
}

# Walk the cone depth first and name each instance on the way back
proc kw_cone_signal {start} {
  if {![dict exists $::kw_cones $start]} {
    set stack [list $start]
    set open [dict create]
    while {[llength $stack]} {
      set top [lindex $stack end]
      if {[dict exists $::kw_cones $top]} {
        set stack [lrange $stack 0 end-1]
      } elseif {![dict exists $open $top]} {
        dict set open $top [kw_inputs $top]
        foreach source [lindex [dict get $open $top] 1] {
          if {![dict exists $::kw_cones $source] && ![dict exists $open $source]} {
            lappend stack $source
          }
        }
      } else {
        # A source still open lies on a loop through this instance and adds nothing new
        lassign [dict get $open $top] id through
        foreach source $through {
          if {[dict exists $::kw_cones $source]} {
            set id [kw_union $id [dict get $::kw_cones $source]]
          }
        }
        dict set ::kw_cones $top $id
        dict unset open $top
        set stack [lrange $stack 0 end-1]
      }
    }
  }
  set names [lindex $::kw_set_names [dict get $::kw_cones $start]]
  return [expr {[llength $names] ? [join $names ,] : "-"}]
}

# Record one driver and return its data loads
set fanout_start [clock seconds]
set largest {0 - - -}
set drivers {}
set excluded {}

proc kw_driver {kind pin name signal_source} {
  upvar largest largest drivers drivers excluded excluded
  lassign [kw_loads $pin] data other
  if {$data > [lindex $largest 0] || ($data > $::fanout_floor)} {
    set signal [expr {$signal_source ne "" ? [kw_cone_signal $signal_source] : [kw_signal $name]}]
    if {$data > [lindex $largest 0]} {
      set largest [list $data $kind $name $signal]
    }
    if {$data > $::fanout_floor} {
      lappend drivers [list $data $kind $name $signal]
    }
  }
  if {$other > $::fanout_floor} {
    lappend excluded [list $other $kind $name]
  }
  return $data
}

# Count the pins on the net of a driver itself, without clock and reset pins
proc kw_net_loads {driver} {
  set loads 0
  set iterator [$driver connected_pin_iterator]
  while {[$iterator has_next]} {
    set pin [$iterator next]
    if {$pin ne $driver && [$pin is_load] && ([$pin is_top_level_port] ||
        [lsearch -exact $::clock_and_reset_pins [$pin port_name]] < 0)} {
      incr loads
    }
  }
  $iterator finish
  return $loads
}

# Input ports, with the largest bit of each port in loads through buffers, in pins on the port net
# itself and in the capacitance of those pins (fF)
set top [sta::top_instance]
set port_inputs [dict create]
foreach port [all_inputs] {
  set name [get_full_name $port]
  set pin [$top find_pin $name]
  set net [get_nets -quiet $name]
  set figures [list [kw_driver port $pin $name {}] [kw_net_loads $pin] \
    [expr {[llength $net] ? 1e15 * [$net pin_capacitance [sta::cmd_scene] max] : 0.0}]]
  set signal [kw_signal $name]
  if {![dict exists $port_inputs $signal]} {
    dict set port_inputs $signal [list 0 - 0 - 0.0 -]
  }
  set row [dict get $port_inputs $signal]
  foreach figure $figures index {0 2 4} {
    if {$figure > [lindex $row $index]} {
      lset row $index $figure
      lset row [expr {$index + 1}] $name
    }
  }
  dict set port_inputs $signal $row
}

# Cells that drive the output ports, and the kind of driver above their buffers and inverters
set port_outputs [dict create]
foreach port [all_outputs] {
  set name [get_full_name $port]
  set cells {}
  set kinds {}
  set iterator [[$top find_pin $name] connected_pin_iterator]
  while {[$iterator has_next]} {
    set pin [$iterator next]
    if {![$pin is_driver]} {
      continue
    }
    if {[$pin is_top_level_port]} {
      lappend cells port
      lappend kinds port
      continue
    }
    set instance [$pin instance]
    lappend cells [[$instance liberty_cell] name]
    while {[kw_is_tree_cell [$instance liberty_cell]]} {
      set inputs [$instance pin_iterator]
      set source ""
      while {[$inputs has_next] && $source eq ""} {
        set input [$inputs next]
        if {[$input is_load]} {
          set connected [$input connected_pin_iterator]
          while {[$connected has_next]} {
            set candidate [$connected next]
            if {[$candidate is_driver]} {
              set source $candidate
            }
          }
          $connected finish
        }
      }
      $inputs finish
      if {$source eq "" || [$source is_top_level_port]} {
        set instance ""
        break
      }
      set instance [$source instance]
    }
    if {$instance eq ""} {
      lappend kinds port
    } else {
      set cell_name [[$instance liberty_cell] name]
      lappend kinds [expr {[string match TIE* $cell_name] ? "tie" :
                           [string match fakeregfile* $cell_name] ? "RAM" :
                           [kw_is_start_cell $cell_name] ? "flop" : "gate"}]
    }
  }
  $iterator finish
  set signal [kw_signal $name]
  if {[dict exists $port_outputs $signal]} {
    lassign [dict get $port_outputs $signal] old_cells old_kinds
    lappend cells {*}$old_cells
    lappend kinds {*}$old_kinds
  }
  dict set port_outputs $signal [list [lsort -unique $cells] [lsort -unique $kinds]]
}

# Flops, RAM tiles and gates, each with the tree of buffers and inverters below it
set iterator [sta::leaf_instance_iterator]
while {[$iterator has_next]} {
  set instance [$iterator next]
  set cell [$instance liberty_cell]
  if {[kw_is_tree_cell $cell]} {
    continue
  }
  set cell_name [$cell name]
  set pins [$instance pin_iterator]
  while {[$pins has_next]} {
    set pin [$pins next]
    if {![$pin is_driver]} {
      continue
    }
    if {[string match TIE* $cell_name]} {
      lassign [kw_loads $pin] data other
      if {$data + $other > $fanout_floor} {
        lappend excluded [list [expr {$data + $other}] tie [get_full_name $pin]]
      }
    } elseif {[string match fakeregfile* $cell_name]} {
      kw_driver RAM $pin [get_full_name $pin] {}
    } elseif {[kw_is_start_cell $cell_name]} {
      set name [get_full_name $instance]
      set source [expr {[kw_is_anonymous $name] ? $instance : ""}]
      regsub {\$_[^/]*$} $name {} name
      kw_driver flop $pin $name $source
    } else {
      kw_driver gate $pin [get_full_name $pin] $instance
    }
  }
  $pins finish
}
$iterator finish

# Write the drivers over the floor, largest first
set fanout [open $::env(KW_FANOUT) w]
puts $fanout "build $::env(KW_BUILD)"
puts $fanout "sources $::env(KW_RTL_HASH)"
puts $fanout "largest [join $largest]"
foreach row [lsort -integer -decreasing -index 0 $drivers] {
  puts $fanout "driver [join $row]"
}
foreach row [lsort -integer -decreasing -index 0 $excluded] {
  puts $fanout "excluded [join $row]"
}
dict for {signal row} $port_inputs {
  lset row 4 [format %.1f [lindex $row 4]]
  puts $fanout "input $signal [join $row]"
}
dict for {signal row} $port_outputs {
  lassign $row cells kinds
  puts $fanout "output $signal [join $kinds ,] [join $cells ,]"
}
close $fanout
puts [format "synth: largest fan-out %d loads, %s %s" {*}[lrange $largest 0 2]]
puts [format "synth: %d drivers over %d loads, %d clock, reset or tie nets apart, in %d s" \
  [llength $drivers] $fanout_floor [llength $excluded] [expr {[clock seconds] - $fanout_start}]]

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

# Write one line per group and stop on a group that matches nothing or has no timed path. Each
# group is first announced as expected, so that the table can tell a missing group from one that
# was never asked for.
set failed 0
set stages [open $::env(KW_STAGES) w]

proc kw_group {channel name selection} {
  upvar failed failed
  puts $channel "expect $name"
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

# Every expected edge of the unit needs a group of its own
source $::env(KW_ROOT)/syn/stages.tcl
set expected_edges {}
if {[dict exists $kw_stage_edges $unit]} {
  set expected_edges [dict get $kw_stage_edges $unit]
}
set mapped_edges {}
foreach {edge map_unit registers ports} $kw_stage_map {
  if {$map_unit eq $unit} {
    lappend mapped_edges $edge
  }
}
foreach edge $expected_edges {
  if {[lsearch -exact $mapped_edges $edge] < 0} {
    puts "synth: FAILED, edge $edge of $unit has no row in syn/stages.tcl"
    set failed 1
  }
}
foreach edge [lsort -unique $mapped_edges] {
  if {[lsearch -exact $expected_edges $edge] < 0} {
    puts "synth: FAILED, edge $edge of $unit is not listed in kw_stage_edges of syn/stages.tcl"
    set failed 1
  }
}

# A pattern may list alternatives separated by |, for a register whose name depends on the build
proc kw_matches {name pattern} {
  foreach alternative [split $pattern |] {
    if {[string match $alternative $name]} {
      return 1
    }
  }
  return 0
}

foreach {edge map_unit registers ports} $kw_stage_map {
  if {$map_unit ne $unit} {
    continue
  }
  foreach pattern $registers {
    set pins {}
    foreach {name pin} $endpoints {
      if {[kw_matches $name $pattern]} {
        lappend pins $pin
      }
    }
    kw_group $stages "$edge $pattern" [list -to $pins]
  }
  foreach pattern $ports {
    set selected {}
    foreach alternative [split $pattern |] {
      lappend selected {*}[get_ports -quiet $alternative]
    }
    kw_group $stages "$edge out:$pattern" [list -to $selected]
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
