# Slow-corner timing and flop list of the floorplanned design, for
# flow/synth_report.py. Run by `make synth` through the stock flow's `run`
# target, so OpenROAD has the flow's environment. The floorplan has no
# buffers (the flow strips abc's), so fanout is rebuilt first, then the
# stock timing repair runs as the layout's own steps run it; wires are still
# ideal. Reset recovery paths stay unbuffered until placement and are not
# reported (the asynchronous path group).
source $::env(SCRIPTS_DIR)/load.tcl
load_design 2_floorplan.odb 2_floorplan.sdc
repair_design_helper
# What the timing repair changes: instances added (buffers) and instances
# whose cell it changed (resizes, swaps).
set masters [dict create]
foreach inst [[ord::get_db_block] getInsts] {
  dict set masters [$inst getName] [[$inst getMaster] getName]
}
repair_timing_helper -setup
set added 0
set resized 0
foreach inst [[ord::get_db_block] getInsts] {
  set name [$inst getName]
  if {![dict exists $masters $name]} {
    incr added
  } elseif {[dict get $masters $name] ne [[$inst getMaster] getName]} {
    incr resized
  }
}
set report $::env(IV_SYNTH_REPORT)
set out [open $report w]
puts $out "== repair added $added resized $resized"
close $out
set out [open $report a]
set insts [[ord::get_db_block] getInsts]
set flops 0
foreach inst $insts {
  if {[[$inst getMaster] isSequential]} {
    incr flops
    puts $out "flop [$inst getName]"
  }
}
puts $out "== cells [llength $insts] flops $flops"
puts $out "== below_target"
close $out
# Every endpoint of the clock's path group under the 2.7 ns slack target (20%
# of the period): the negative ones give the total negative slack.
report_checks -path_delay max -scenes slow -path_group clk_i -slack_max 2.7 \
  -group_path_count 1000000 -endpoint_path_count 1 -format end -digits 3 >> $report
set out [open $report a]
puts $out "== reg2reg"
close $out
report_checks -path_delay max -scenes slow -path_group clk_i -from [all_registers] \
  -to [all_registers] -group_path_count 20 -endpoint_path_count 1 -format end -digits 3 >> $report
set out [open $report a]
puts $out "== ports"
close $out
report_checks -path_delay max -scenes slow -path_group clk_i -from [all_inputs] \
  -group_path_count 5 -endpoint_path_count 1 -format end -digits 3 >> $report
report_checks -path_delay max -scenes slow -path_group clk_i -to [all_outputs] \
  -group_path_count 5 -endpoint_path_count 1 -format end -digits 3 >> $report
set out [open $report a]
puts $out "== end"
close $out
