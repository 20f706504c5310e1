# =============================================================================
# sta.tcl : register-to-register timing after synthesis
# =============================================================================
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach lib [glob $lib_dir/asap7sc7p5t_*_RVT_SS_nldm_*.lib*] {
  read_liberty $lib
}
read_verilog $::env(ACS_NETLIST)
link_design $::env(ACS_TOP)
read_sdc $::env(ACS_SDC)

report_checks -path_delay max -from [all_registers -clock_pins] \
  -to [all_registers -data_pins] -format full -digits 1
report_checks -path_delay max -from [all_registers -clock_pins] \
  -to [get_pins pm_out*/D] -format end -digits 1
report_wns -digits 1
