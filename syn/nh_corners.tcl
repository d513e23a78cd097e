# Worst setup and hold path at each corner, cell counts and the nets left
# unrouted, of a finished layout

# The flow's final report times every corner in one run and gives only the
# worst slack over all of them, so each corner is reported here on its own.
# The script runs as the flow's POST_FINAL_REPORT_TCL hook, or on its own
# through the flow's run target on a layout that finished without it.
if { [[ord::get_db] getChip] eq "NULL" } {
  source $::env(SCRIPTS_DIR)/load.tcl
  load_design 6_final.odb 6_final.sdc
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set_propagated_clock [all_clocks]
}

set final $::env(REPORTS_DIR)/6_finish_corners.rpt
set report $final.tmp
close [open $report w]

proc corner_section { file title command } {
  set out [open $file a]
  puts $out "\n[string repeat = 74]\n$title\n[string repeat - 74]"
  close $out
  uplevel #0 "$command >> $file"
}

foreach corner $::env(CORNERS) {
  corner_section $report "finish $corner report_checks -path_delay max" \
    "report_checks -path_delay max -scenes $corner -format full_clock_expanded"
  corner_section $report "finish $corner report_checks -path_delay min" \
    "report_checks -path_delay min -scenes $corner -format full_clock_expanded"
}

# cells
# Fill, tap and other physical-only cells are left out of the count, as
# they are out of the final netlist.
set block [ord::get_db_block]
set physical [find_physical_only_masters]
set cells 0
set macros 0
set area 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master getName] in $physical } {
    continue
  }
  if { [$master isBlock] } {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight]}]
}
set area [expr {$area / [$block getDbUnitsPerMicron] ** 2}]
set out [open $report a]
puts $out "\n[string repeat = 74]\nfinish cells\n[string repeat - 74]"
puts $out "cells $cells\nmacros $macros\narea [format %.1f $area] um^2"
close $out

# unrouted nets
# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if { $pins > 1 && [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
set out [open $report a]
puts $out "\n[string repeat = 74]\nfinish unrouted nets\n[string repeat - 74]\nunrouted nets $unrouted"
close $out

file rename -force $report $final
