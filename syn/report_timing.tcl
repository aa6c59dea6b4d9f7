foreach lib $::env(VDF_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(VDF_NETLIST) {
  read_verilog $netlist
}
link_design $::env(VDF_DESIGN)
read_sdc $::env(VDF_SDC)

report_checks -path_delay max -digits 0
report_checks -path_delay min -digits 0
report_worst_slack -max -digits 0
report_worst_slack -min -digits 0
report_tns -digits 0

# worst path per endpoint, for the per-unit summary
report_checks -path_delay max -group_path_count 100000 -endpoint_path_count 1 -unique_paths_to_endpoint -format end -digits 0
