# Pre-placement timing at the slow corner

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach group {AO INVBUF OA SEQ SIMPLE} {
  foreach lib [glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*] {
    read_liberty $lib
  }
}
read_liberty $lib_dir/fakeregfile_128x64.lib

read_verilog $::env(KW_NETLIST)
link_design $::env(KW_UNIT)
read_sdc $::env(KW_ROOT)/syn/kw.sdc

# Before placement the reset net is unbuffered, so only data pins and outputs are timed
set_false_path -to [all_registers -async_pins]

set report $::env(KW_REPORT)
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -fields {fanout} \
  -digits 1 > $report
report_checks -path_delay max -format end -group_path_count 200 >> $report

set wns [sta::worst_slack -max]
set tns [sta::total_negative_slack -max]
puts [format "synth: worst setup slack %.1f ps, total negative slack %.1f ps at 2780 ps, slow corner" \
  $wns $tns]
