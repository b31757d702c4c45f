# Hold check after global route

# The incremental route after the last timing repair of global route can move hold slack, because
# detailed placement legalizes the new hold buffers and their nets are routed again. In kw_state
# this left RAM write pins 23 ps short of hold at the fast corner. Repair hold again with the global
# route parasitics while the worst endpoint is under the floor of syn/config.mk, to its margin, and
# route the changed nets again, at most three times.
set floor $::env(KW_POST_GRT_HOLD_FLOOR)
set margin $::env(KW_POST_GRT_HOLD_MARGIN)
for {set pass 1} {$pass <= 3} {incr pass} {
  estimate_parasitics -global_routing
  set slack [expr {[sta::worst_slack_cmd min] * 1e12}]
  puts [format "post_grt: pass %d, worst hold slack %.1f ps, floor %s ps" $pass $slack $floor]
  if {$slack >= $floor} {
    break
  }

  # Repair hold only, then legalize and route the nets that changed
  repair_timing -hold -hold_margin $margin -setup_margin $::env(SETUP_SLACK_MARGIN) \
    -max_buffer_percent 100 -verbose
  global_route -start_incremental
  detailed_placement
  global_route -end_incremental \
    -congestion_report_file $::env(REPORTS_DIR)/congestion_post_hold_repair.rpt
}
estimate_parasitics -global_routing
puts [format "post_grt: worst hold slack %.1f ps, worst setup slack %.1f ps" \
  [expr {[sta::worst_slack_cmd min] * 1e12}] \
  [expr {[sta::worst_slack_cmd max] * 1e12}]]

# Extra hold margin on the output ports
# syn/config.mk gives a unit whose output ports lost hold from global route to extracted parasitics
# a margin on them alone. The repair reads syn/kw.sdc again, lowers the minimum output delay of
# every output by the margin, repairs hold and routes the changed nets, and then reads syn/kw.sdc
# once more, so that the stages after it keep the repository's constraints.
set port_margin $::env(KW_PORT_HOLD_MARGIN)
if {$port_margin > 0} {
  read_sdc $::env(KW_SDC_FILE)
  set_propagated_clock [all_clocks]
  set_output_delay -clock clk {*}$::reference -min [expr {$::output_min - $port_margin}] $::outputs
  estimate_parasitics -global_routing
  puts [format "post_grt: %d output ports with %d ps more hold margin, worst hold slack %.1f ps" \
    [llength $::outputs] $port_margin [expr {[sta::worst_slack_cmd min] * 1e12}]]
  repair_timing -hold -hold_margin 0 -setup_margin $::env(SETUP_SLACK_MARGIN) \
    -max_buffer_percent 100 -verbose
  global_route -start_incremental
  detailed_placement
  global_route -end_incremental \
    -congestion_report_file $::env(REPORTS_DIR)/congestion_post_port_hold_repair.rpt
  read_sdc $::env(KW_SDC_FILE)
  set_propagated_clock [all_clocks]
  estimate_parasitics -global_routing
  puts [format "post_grt: constraints of %s read again, worst hold slack %.1f ps, worst setup slack %.1f ps" \
    [file tail $::env(KW_SDC_FILE)] [expr {[sta::worst_slack_cmd min] * 1e12}] \
    [expr {[sta::worst_slack_cmd max] * 1e12}]]
}
