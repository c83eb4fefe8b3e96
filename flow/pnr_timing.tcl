# Routed and unrouted nets and per-corner timing of the routed block, for
# flow/pnr_report.py. Run by `make pnr` through the stock flow's `run` target
# after `finish`, outside the layout: the final database and SDC, the
# parasitics the flow extracted, propagated clocks, the stock reports at
# each corner.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef
set report $::env(IV_PNR_TIMING)
close [open $report w]
proc section { report name } {
  set out [open $report a]
  puts $out "== $name"
  close $out
}
# Routing: every signal net with two or more pins needs wires.
set routed 0
set unrouted {}
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  } else {
    incr routed
  }
}
section $report "routing"
set out [open $report a]
puts $out "nets routed $routed unrouted [llength $unrouted]"
foreach name $unrouted {
  puts $out "unrouted $name"
}
close $out
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    # Every violating endpoint (for the total negative slack), then the
    # worst ten paths, reset recovery (setup) and removal (hold) included.
    section $report "$corner $check violators"
    report_checks -path_delay $delay -scenes $corner -slack_max 0 -group_path_count 1000000 \
      -endpoint_path_count 1 -format end -digits 3 >> $report
    section $report "$corner $check worst"
    report_checks -path_delay $delay -scenes $corner -group_path_count 10 \
      -endpoint_path_count 1 -sort_by_slack -format summary -digits 3 >> $report
    section $report "$corner $check reset"
    report_checks -path_delay $delay -scenes $corner -path_group asynchronous \
      -group_path_count 1 -format summary -digits 3 >> $report
  }
}
section $report end
