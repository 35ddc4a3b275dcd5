# Timing of the synthesized netlist at the slow corner, before placement
# Environment: LIB_FILES (slow-corner liberty files), NETLIST, DESIGN_NAME, SDC_FILE, REPORT
foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

# Resets are not buffered until placement, so only data pins are timed here
set_false_path -from [get_ports rst_ni]

report_checks -path_delay max -group_path_count 3 -fields {fanout cap slew} -digits 1 > $::env(REPORT)
report_worst_slack -max -digits 1 >> $::env(REPORT)
report_tns -digits 1 >> $::env(REPORT)
