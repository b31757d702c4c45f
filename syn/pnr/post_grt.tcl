# Hold check after global route

# The incremental route after the last timing repair of global route can move hold slack, because
# detailed placement legalizes the new hold buffers and their nets are routed again. In kw_state
# this left RAM write pins 23 ps short of hold at the fast corner. Repair hold again with the global
# route parasitics while any endpoint is negative, to the flow's usual 10 ps margin, and route the
# changed nets again, at most three times.
set margin $::env(KW_POST_GRT_HOLD_MARGIN)
for {set pass 1} {$pass <= 3} {incr pass} {
  estimate_parasitics -global_routing
  set slack [expr {[sta::worst_slack_cmd min] * 1e12}]
  puts [format "post_grt: pass %d, worst hold slack %.1f ps" $pass $slack]
  if {$slack >= 0} {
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
