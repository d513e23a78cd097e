# Worst setup, hold, recovery and removal at each corner, port drive and load,
# cell counts and the nets left unrouted, of a finished layout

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

# recovery and removal
# OpenSTA times these only while sta_recovery_removal_checks_enabled is set,
# so the report states it. Every asynchronous pin that no tie cell holds must
# be the endpoint of a timed recovery and removal path.
proc tied_pin { pin } {
  set drivers [get_pins -quiet -of_objects [get_nets -of_objects $pin] -filter "direction == output"]
  if { [llength $drivers] == 0 } {
    return 0
  }
  foreach driver $drivers {
    if { ![string match TIE* [get_property [get_cells -of_objects $driver] ref_name]] } {
      return 0
    }
  }
  return 1
}

proc reset_pins {} {
  set pins {}
  set tied 0
  foreach pin [all_registers -async_pins] {
    if { [tied_pin $pin] } {
      incr tied
    } else {
      lappend pins $pin
    }
  }
  list $pins $tied
}

lassign [reset_pins] async_pins tied
foreach corner $::env(CORNERS) {
  set out [open $report a]
  puts $out "\n[string repeat = 74]\nfinish $corner recovery and removal\n[string repeat - 74]"
  puts $out "recovery removal checks $::sta_recovery_removal_checks_enabled"
  puts $out "reset port [llength [get_ports -quiet rst_n]]"
  puts $out "asynchronous pins [llength $async_pins]"
  puts $out "tied asynchronous pins $tied"
  foreach {check delay} {recovery max removal min} {
    set paths {}
    if { [llength $async_pins] > 0 } {
      set paths [find_timing_paths -path_delay $delay -scenes $corner -to $async_pins \
        -group_path_count [llength $async_pins] -endpoint_path_count 1]
    }
    set endpoints {}
    set worst ""
    foreach path $paths {
      lappend endpoints [get_full_name [get_property $path endpoint]]
      set slack [get_property $path slack]
      if { $worst eq "" || $slack < $worst } {
        set worst $slack
      }
    }
    puts $out "$check timed pins [llength [lsort -unique $endpoints]]"
    if { $worst eq "" } {
      puts $out "$check slack none"
    } else {
      puts $out "$check slack [format %.2f $worst]"
    }
  }
  close $out
  if { [llength $async_pins] > 0 } {
    report_checks -path_delay max -scenes $corner -to $async_pins -format full_clock_expanded >> $report
    report_checks -path_delay min -scenes $corner -to $async_pins -format full_clock_expanded >> $report
  }
}

# port drive and load
# The constraints as the flow wrote them are read back with stub commands,
# and every non-clock input without a driving cell and every output without
# a load is listed.
set sdc_copy $::env(OBJECTS_DIR)/6_corners_ports.sdc
write_sdc -no_timestamp $sdc_copy
set reader [interp create -safe]
$reader eval {
  set driven {}
  set loaded {}
  proc get_ports { args } { return [lindex $args end] }
  proc set_driving_cell { args } { lappend ::driven {*}[lindex $args end] }
  proc set_load { args } {
    if { [lindex $args end-1] > 0 } { lappend ::loaded {*}[lindex $args end] }
  }
  set output_min {}
  set input_min {}
  set hold_uncertainty {}
  proc delay { args } {
    if { "-min" in $args || "-max" ni $args } { return [lindex $args 0] }
    return ""
  }
  proc set_output_delay { args } { lappend ::output_min [delay {*}$args] }
  proc set_input_delay { args } { lappend ::input_min [delay {*}$args] }
  proc set_clock_uncertainty { args } {
    if { "-setup" ni $args } {
      lappend ::hold_uncertainty [lsearch -inline -regexp $args {^[0-9.]+$}]
    }
  }
  proc unknown { args } { return "" }
}
set file [open $sdc_copy]
$reader eval [read $file]
close $file
set driven [$reader eval { set driven }]
set loaded [$reader eval { set loaded }]
set output_min [lsort -real [lsearch -all -inline -not [$reader eval { set output_min }] {}]]
set input_min [lsort -real [lsearch -all -inline -not [$reader eval { set input_min }] {}]]
set hold_uncertainty [lsort -real [$reader eval { set hold_uncertainty }]]
interp delete $reader

set undriven {}
foreach port [all_inputs -no_clocks] {
  if { [get_full_name $port] ni $driven } {
    lappend undriven [get_full_name $port]
  }
}
set unloaded {}
foreach port [all_outputs] {
  if { [get_full_name $port] ni $loaded } {
    lappend unloaded [get_full_name $port]
  }
}
set out [open $report a]
puts $out "\n[string repeat = 74]\nfinish port drive and load\n[string repeat - 74]"
puts $out "inputs [llength [all_inputs -no_clocks]]\noutputs [llength [all_outputs]]"
puts $out "undriven inputs [llength $undriven]\nunloaded outputs [llength $unloaded]"

# An output must hold at least as long after the clock as the longest hold
# that an input is credited with. Its hold lasts the smallest hold
# uncertainty less the largest minimum output delay.
if { [llength $output_min] && [llength $input_min] && [llength $hold_uncertainty] } {
  puts $out "output hold [format %.2f [expr {[lindex $hold_uncertainty 0] - [lindex $output_min end]}]]"
  puts $out "input hold credit [format %.2f [lindex $input_min end]]"
} else {
  puts $out "output hold none"
}
foreach port $undriven {
  puts $out "undriven $port"
}
foreach port $unloaded {
  puts $out "unloaded $port"
}
close $out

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
