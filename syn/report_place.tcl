# Worst setup paths of the core clock and reset recovery after global and detailed
# placement, with placement parasitics and ideal clocks.
set lib_dir $::env(PLATFORM_DIR)/lib/NLDM
foreach lib [concat [glob $lib_dir/*RVT_SS*.lib*] [glob $lib_dir/fake*.lib]] {
  read_liberty $lib
}
read_db $::env(RESULTS_DIR)/3_place.odb
read_sdc $::env(RESULTS_DIR)/3_place.sdc
source $::env(PLATFORM_DIR)/setRC.tcl
estimate_parasitics -placement
report_checks -path_group clk_core -format end -group_path_count 10
report_checks -path_group clk_core
report_checks -path_group asynchronous -format end -group_path_count 5
report_checks -path_group asynchronous
report_tns
report_wns
