# =============================================================================
# sta_placed.tcl : register-to-register timing after placement
# =============================================================================
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach lib [glob $lib_dir/asap7sc7p5t_*_RVT_SS_nldm_*.lib*] {
  read_liberty $lib
}
read_db $::env(ACS_ODB)
read_sdc $::env(ACS_SDC)
source $::env(FLOW_HOME)/platforms/asap7/setRC.tcl
estimate_parasitics -placement

set registers [all_registers -clock_pins]
puts "=== path metric to path metric"
report_checks -path_delay max -from $registers -to [get_pins pm_out*/D] -format full -digits 1
puts "=== any register to low-margin or decision"
report_checks -path_delay max -from $registers \
  -to [concat [get_pins low_margin*/D] [get_pins decision*/D]] -format end -digits 1
puts "=== path metric to low-margin, margin held static"
report_checks -path_delay max -from [get_pins pm_q*/CLK] \
  -to [get_pins low_margin*/D] -format end -digits 1
