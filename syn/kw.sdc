# Kawau-GBDT timing constraints

# The design and every unit share this file. Times are in picoseconds, the unit of the ASAP7
# standard-cell libraries, which are read before the memory libraries.

# Clock at 360 MHz
set clock_period 2780
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
# A hold check launches and captures on the same edge, so the period jitter in the setup figure
# does not apply, and with propagated clocks the skew inside a unit is already in the analysis.
# Hold keeps 25 ps for the skew to a far register on another unit's clock tree and for on-chip
# variation.
set_clock_uncertainty -hold 25 [get_clocks clk]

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
# the acceptance and slot logic of kw_msgsplit through the line select of kw_arbiter. Before
# placement kw_ingress needs about 820 ps for it and kw_msgsplit about 570 ps after it. kw_ingress
# keeps its 1,400 ps, kw_arbiter gets 400 ps for the two-way select, the cut and its route, and
# kw_msgsplit the remaining 980 ps. At a split of 300 ps for kw_arbiter and 1,080 ps for
# kw_msgsplit, the routed kw_arbiter missed by 42.6 ps on this path, four gates and its port
# buffers, while the routed kw_msgsplit had 183.0 ps to spare after it. Every other field of the beat leaves a register, through at most the gate
# with the beat's valid and the line select, and so does every field of the message map except the
# current beat, which passes through kw_msgsplit without logic. beat_t and split_t therefore keep
# the registered boundary.
if {[current_design] eq "kw_arbiter"} {
  kw_budget beat_end_o* out 980
} else {
  kw_budget beat_end_o* out 1380
}
kw_budget beat_end_a_i* in 1400
kw_budget beat_end_b_i* in 1400
kw_budget beat_end_i* in 1800

# Reset
# At the top, rst_n only reaches the two stages of the reset synchronizer, which resolve a release
# near the clock edge. A unit port rst_n is the synchronized reset and stays timed, so its recovery
# and removal are checked at every reset pin. kw_ingress has the port names of the top too, so the
# design name decides.
if {[current_design] eq "kw_top"} {
  set_false_path -from [get_ports rst_n]
}

# Input drive
# Every input is driven by a register: a register of the unit before it, or one of the MAC, the
# AXI4-Lite master or the order-entry logic at the top. Synthesis maps such a register to DFFHQNx1
# and drives the port from its QN pin through INVx1, the weakest port driver in the unit netlists.
set_driving_cell -lib_cell INVx1_ASAP7_75t_R -pin Y $inputs

# The consumer side of each combinational crossing is driven by the last gate of the producer's
# logic. The producer is timed against the whole far load below, which its layout sizes that gate
# for, so the consumer takes a sized driver (BUFx4f) rather than the x1 gate of the unsized netlist
# (AO21x1 in all four producers). With AO21x1 the 20 RAM tiles on ram_read_i of kw_state are
# driven unbuffered, which no layout leaves.
foreach pattern {beat_end_i* beat_end_a_i* beat_end_b_i* ram_read_i* dirs_i* score_i*} {
  set ports [get_ports -quiet $pattern]
  if {[llength $ports]} {
    set_driving_cell -lib_cell BUFx4f_ASAP7_75t_R -pin Y $ports
  }
}

# Output load
# An output drives the input pins that the units after it have on its net, given here in fF.
# Synthesis buffers every net to at most 10 pins, so the loads behind the first buffers of the far
# unit are timed inside that unit and are not part of this load. Each figure is the pin capacitance
# of the largest bit of the far port's net in the fan-out data of make fanout (fanout_table.py
# ports) at the shipped build. Ports into kw_binner, kw_node and kw_tree take the figure of the
# layout build, which is what one register copy per tree or comparator group drives at the shipped
# build too. The connections are those of kw_top with the register copies.
set loaded_outputs {}

proc kw_load {units pattern femtofarads} {
  if {$units ne "*" && [lsearch -exact $units [current_design]] < 0} {
    return
  }
  set ports {}
  foreach name $pattern {
    lappend ports {*}[get_ports -quiet $name]
  }
  if {[llength $ports]} {
    set_load $femtofarads $ports
    foreach port $ports {
      lappend ::loaded_outputs [get_full_name $port]
    }
  }
}

# Top-level outputs, each captured by one register of the MAC, the AXI4-Lite master, the interrupt
# controller or the order-entry logic (the data input of DFFHQNx1)
kw_load * {s_axis_tready s_axis_b_tready m_dec_* m_log_tvalid m_log_tdata* m_log_tlast} 0.5
kw_load * {s_axil_awready s_axil_wready s_axil_bvalid s_axil_bresp* s_axil_arready} 0.5
kw_load * {s_axil_rvalid s_axil_rdata* s_axil_rresp* irq} 0.5

# kw_ingress
# The outputs of kw_ingress and kw_arbiter that face each other have no fan-out data yet. Until
# make fanout has figures with kw_arbiter, each takes the figure of the single-line net that it
# replaces.
kw_load kw_ingress gcfg_o* 6.5        ;# gcfg_a_i or gcfg_b_i of kw_arbiter
kw_load kw_ingress beat_o* 4.0        ;# beat_a_i or beat_b_i of kw_arbiter
kw_load kw_ingress beat_end_o* 4.4    ;# beat_end_a_i or beat_end_b_i of kw_arbiter
kw_load kw_ingress frame_o* 3.6       ;# frame_a_i or frame_b_i of kw_arbiter
kw_load kw_ingress count_o* 2.9       ;# count_ingress_a_i or count_ingress_b_i of kw_csr

# kw_arbiter
kw_load kw_arbiter gcfg_o* 6.5        ;# gcfg_i of kw_msgsplit (4.3) and kw_extract (2.2)
kw_load kw_arbiter beat_o* 4.0        ;# beat_i of kw_msgsplit
kw_load kw_arbiter beat_end_o* 4.4    ;# beat_end_i of kw_msgsplit
kw_load kw_arbiter frame_o* 11.6      ;# frame_i of kw_align (3.6) and kw_state (8.0, estimated from its 16 tag compares, not measured)
kw_load kw_arbiter {status_o* count_o*} 2.9 ;# arb_status_i and count_arbiter_i of kw_csr

# kw_msgsplit
kw_load kw_msgsplit split_o* 6.1      ;# split_i of kw_extract
kw_load kw_msgsplit accept_o* 1.8     ;# accept_i of kw_ctx
kw_load kw_msgsplit count_o* 1.4      ;# count_split_i of kw_csr

# kw_extract
kw_load kw_extract slot_o* 11.6       ;# slot_i of kw_instcam (3.9) and slot_early_i of kw_feature
kw_load kw_extract key_o* 3.9         ;# key_i of one group of 64 CAM entries
kw_load kw_extract select_o* 2.4      ;# select_i of kw_feature
kw_load kw_extract field_o* 12.0      ;# field_i of kw_state (3.8) and kw_feature (8.2)
kw_load kw_extract readback_o* 1.1    ;# readback_extract_i of kw_ctx
kw_load kw_extract count_o* 4.6       ;# count_extract_i of kw_csr

# kw_instcam
kw_load kw_instcam ram_read_o* 93.7   ;# ram_read_i of kw_state, the address pins of 20 RAM tiles
kw_load kw_instcam slot_o* 4.4        ;# slot_i of kw_state
kw_load kw_instcam data_o* 2.5        ;# cam_data_i of kw_csr

# kw_state
kw_load kw_state words_o* 16.5        ;# words_i of kw_feature
kw_load kw_state slot_o* 0.5          ;# slot_i of kw_feature
kw_load kw_state act_data_o* 1.9      ;# act_data_i of kw_csr
kw_load kw_state readback_o* 1.0      ;# readback_state_i of kw_ctx
kw_load kw_state retire_o* 3.5        ;# state_retire_i of kw_ctx, as retire_i from kw_align

# kw_feature
kw_load kw_feature lane_o* 4.3        ;# lane_i of one comparator group of kw_binner
kw_load kw_feature map_o* 3.1         ;# map_i of one comparator group of kw_binner
kw_load kw_feature lane_context_o* 0.6 ;# lane_context_i of one comparator group of kw_binner
kw_load kw_feature map_context_o* 2.1 ;# map_context_i of one comparator group of kw_binner
kw_load kw_feature slot_o* 16.9       ;# slot_i of kw_binner, into 32 tree slot copies
kw_load kw_feature readback_o* 0.5    ;# readback_feature_i of kw_ctx
kw_load kw_feature count_o* 2.5       ;# count_feature_i of kw_csr

# kw_binner
kw_load kw_binner bin_o* 4.3          ;# bin_i of the kw_node banks of one tree
kw_load kw_binner tree_slot_o* 4.8    ;# slot_i of kw_node (3.8) and tree_slot_i of kw_tree (1.0)
kw_load kw_binner slot_o* 0.5         ;# slot_i of kw_tree
kw_load kw_binner readback_o* 0.6     ;# readback_binner_i of kw_ctx

# kw_node
kw_load kw_node dirs_o* 4.4           ;# dirs_i of kw_tree
kw_load kw_node readback_o* 1.0       ;# readback_node_i of kw_ctx

# kw_tree
kw_load kw_tree slot_o* 4.5           ;# slot_i of kw_align
kw_load kw_tree score_o* 2.1          ;# score_i of kw_align
kw_load kw_tree readback_o* 1.0       ;# readback_tree_i of kw_ctx

# kw_align
kw_load kw_align retire_o* 3.5        ;# retire_i of kw_ctx
kw_load kw_align count_o* 2.4         ;# count_align_i of kw_csr

# kw_ctx
# shadow_i of kw_extract (4.6), kw_state (3.8), kw_feature (4.2), and the copy registers of
# kw_binner (16.9), kw_node (16.8) and kw_tree (17.3)
kw_load kw_ctx shadow_o* 63.6
# readback_i into the copy registers of kw_binner (16.9), kw_node (16.8) and kw_tree (17.2)
kw_load kw_ctx readback_o* 50.9
# readback_i of kw_extract (3.2), kw_state (4.1) and kw_feature (0.6)
kw_load kw_ctx readback_late_o* 7.9
kw_load kw_ctx ctx_o* 2.4             ;# ctx_i of kw_msgsplit (1.9) and kw_extract (0.5)
kw_load kw_ctx reg_o* 2.0             ;# ctx_reg_i of kw_csr
kw_load kw_ctx count_o* 1.9           ;# count_ctx_i of kw_csr

# kw_csr
kw_load kw_csr gcfg_o* 1.5            ;# gcfg_i of both kw_ingress (0.5 each) and kw_ctx (0.5)
kw_load kw_csr acfg_o* 1.0            ;# acfg_i of kw_arbiter, no fan-out data yet
kw_load kw_csr ctx_reg_o* 3.6         ;# reg_i of kw_ctx
kw_load kw_csr commit_o* 3.8          ;# commit_i of kw_state
kw_load kw_csr cam_commit_o* 5.0      ;# commit_i of one group of 64 CAM entries
kw_load kw_csr cam_query_o* 2.6       ;# query_i of kw_instcam
kw_load kw_csr act_write_o* 20.0      ;# act_write_i of kw_state, with the write pins of 2 RAM tiles
kw_load kw_csr act_query_o* 10.0      ;# act_query_i of kw_state, with the read pins of 2 RAM tiles

# kw_front, the front-end units synthesized together, whose ports are nets of kw_top
kw_load kw_front frame_status* 11.6   ;# frame_i of kw_align (3.6) and kw_state (8.0, estimated from its 16 tag compares, not measured)
kw_load kw_front accept* 1.8          ;# accept_i of kw_ctx
kw_load kw_front slot_extract* 11.6   ;# slot_i of kw_instcam, slot_early_i of kw_feature
kw_load kw_front key_request* 4.2     ;# key_i of one group of CAM entries
kw_load kw_front lane_select* 2.4     ;# select_i of kw_feature
kw_load kw_front field_lanes* 12.0    ;# field_i of kw_state and kw_feature
kw_load kw_front readback_extract* 1.1 ;# readback_extract_i of kw_ctx
kw_load kw_front {count_ingress* count_split* count_extract*} 4.6 ;# counter inputs of kw_csr
kw_load kw_front {arbiter_status* count_arbiter*} 2.9 ;# arb_status_i and count_arbiter_i of kw_csr

# Stop on an output that no row above gives a load, so that a new port is not timed unloaded
foreach port [all_outputs] {
  if {[lsearch -exact $loaded_outputs [get_full_name $port]] < 0} {
    error "syn/kw.sdc gives output [get_full_name $port] of [current_design] no load"
  }
}
