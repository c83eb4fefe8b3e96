# Slow-corner timing and flop list of the floorplanned design, for
# flow/synth_report.py. Run by `make synth` through the stock flow's `run`
# target, so OpenROAD has the flow's environment.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 2_floorplan.odb 2_floorplan.sdc
set report $::env(IV_SYNTH_REPORT)
set out [open $report w]
set block [ord::get_db_block]
set insts [$block getInsts]
set flops 0
foreach inst $insts {
  if {[[$inst getMaster] isSequential]} {
    incr flops
    puts $out "flop [$inst getName]"
  }
}
puts $out "== cells [llength $insts] flops $flops"
puts $out "== setup"
close $out
report_worst_slack -max -digits 3 >> $report
report_tns -max -digits 3 >> $report
set out [open $report a]
puts $out "== reg2reg"
close $out
report_checks -path_delay max -scenes slow -from [all_registers] -to [all_registers] \
  -group_path_count 20 -endpoint_path_count 1 -format end -digits 3 >> $report
set out [open $report a]
puts $out "== ports"
close $out
report_checks -path_delay max -scenes slow -from [all_inputs] -format end -digits 3 >> $report
report_checks -path_delay max -scenes slow -to [all_outputs] -format end -digits 3 >> $report
set out [open $report a]
puts $out "== end"
close $out
