# Kawau-GBDT timing constraints

# The design and every unit share this file. Times are in picoseconds, the unit of the ASAP7
# standard-cell libraries, which are read before the memory libraries.

# Clock at 360 MHz
set clock_period 2780
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

# Clock reference of the ports
# A unit is laid out alone, but the registers beyond its ports sit on the same balanced clock tree,
# so port delays are taken from the clock arrival at one of the unit's own flops. With an ideal
# clock that arrival is the clock edge, and after clock tree synthesis it carries each corner's
# insertion delay, which the far register would see too. The clock uncertainty covers the skew
# between them.
set reference {}
set flop_clocks {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
    dict set flop_clocks [get_full_name $pin] $pin
  }
}
if {[dict size $flop_clocks]} {
  set first [lindex [lsort [dict keys $flop_clocks]] 0]
  set reference [list -reference_pin [dict get $flop_clocks $first]]
}

# Registered boundaries
# Every unit output except the four below leaves a register, and every top-level port meets a
# register in the MAC or the order-entry logic. A maximum of a fifth of the period covers the far
# register's clock to output or setup plus buffering and the route between unit floorplans. The
# minimum input delay is a fast-corner clock to output with no wire, and the minimum output delay is
# the far register's hold time, so hold is checked with no credit for the route.
set boundary_max [expr {0.2 * $clock_period}]
set input_min 20
set output_min -20

set_input_delay -clock clk {*}$reference -max $boundary_max $inputs
set_input_delay -clock clk {*}$reference -min $input_min $inputs
set_output_delay -clock clk {*}$reference -max $boundary_max $outputs
set_output_delay -clock clk {*}$reference -min $output_min $outputs

# Combinational crossings between units
# Four unit outputs are not registered. Each crossing gets one period, shared between the
# producer (output delay) and the consumer (input delay). A port list that is empty in the
# current design is skipped.
proc kw_budget {pattern direction delay} {
  if {$direction eq "in"} {
    set ports [get_ports -quiet $pattern]
    if {[llength $ports]} {
      set_input_delay -clock clk {*}$::reference -max $delay $ports
    }
  } else {
    set ports [get_ports -quiet $pattern]
    if {[llength $ports]} {
      set_output_delay -clock clk {*}$::reference -max $delay $ports
    }
  }
}

# The CAM match and encode in kw_instcam drive the state RAM address in kw_state. The consumer keeps
# 900 ps for the address mux, the route to the RAM tiles and their 50 ps address setup.
kw_budget ram_read_o* out 900
kw_budget ram_read_i* in [expr {$clock_period - 900}]

# The node bank next state in kw_node drives the path logic of kw_tree. The worst path of kw_node
# starts at the context id of slot_i, which arrives after the registered port delay and fans out to
# the configuration select of every node, so after clock tree synthesis at the reduced layout build
# kw_node needs about 1,380 ps from the clock edge to dirs_o. kw_tree needs about 480 ps from dirs_i
# to its leaf registers before placement at the shipped size. The period is split 1,780 to 1,000.
kw_budget dirs_o* out 1000
kw_budget dirs_i* in 1780

# The final add and compare of kw_tree drive the record mux and port register of kw_align, which
# needs 900 ps.
kw_budget score_o* out 900
kw_budget score_i* in [expr {$clock_period - 900}]

# The payload end of kw_ingress is decoded from its capture flops in the capture cycle and drives
# the acceptance and slot logic of kw_msgsplit. Before placement kw_ingress needs about 820 ps for
# it and kw_msgsplit about 570 ps after it, so the period is split 1,400 to 1,380. Every other field
# of the beat leaves a register, through at most the gate with the beat's valid, and so does every
# field of the message map except the current beat, which passes through kw_msgsplit without logic.
# beat_t and split_t therefore keep the registered boundary.
kw_budget beat_end_o* out 1380
kw_budget beat_end_i* in 1400

# Reset
# At the top, rst_n only reaches the two stages of the reset synchronizer, which resolve a release
# near the clock edge. A unit port rst_n is the synchronized reset and stays timed.
if {[llength [get_ports -quiet s_axis_tvalid]] && [llength [get_ports -quiet rst_n]]} {
  set_false_path -from [get_ports rst_n]
}

# Output load of a few gate inputs, in femtofarads
set_load 3.0 $outputs
