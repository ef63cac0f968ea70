foreach lib $::env(GSK_STA_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(GSK_STA_NETLIST) {
  read_verilog $netlist
}
link_design $::env(GSK_SYN_TOP)
read_sdc $::env(GSK_ROOT)/syn/gsk.sdc

# Reset nets are unbuffered until placement, so only data pins are timed here.
set_false_path -to [all_registers -async_pins]

# SETUP
report_checks -path_delay max -group_path_count 10 -fields {fanout cap slew} -digits 1
report_checks -path_delay max -group_path_count 100000 -slack_max 0 -format end -digits 1

# REGISTER TO REGISTER
# A unit run gives every port a third of the period, so its worst path between flops is
# reported apart from the port paths.
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -format end -digits 1

# SUMMARY
set cells [get_cells -hierarchical -filter "is_hierarchical == 0" *]
puts "cells [llength $cells]"
puts "flops [llength [all_registers -cells]]"
report_worst_slack -max -digits 1
report_tns -digits 1
