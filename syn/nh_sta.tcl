# Timing of a synthesized netlist in OpenSTA, run through the flow's run target
# with its environment, once per corner (NH_STA_CORNER). NH_STA_STEP lists the
# steps joined by +: report writes the timing report, boxes adds the worst
# paths between black boxes to it, and model writes the design's timing model
# for the level above.

# Each corner is timed in its own run. With both corners defined in one run,
# OpenSTA stalls on nh_dc_unload, which has about 18,000 XOR cells: report_tns
# had not finished after 12 minutes, against under three minutes with either
# corner alone. OpenSTA warns that the XOR arcs of the fast library do not
# match those of the slow one, which is the likely cause.
set started [clock milliseconds]
set corner $::env(NH_STA_CORNER)
set steps [split $::env(NH_STA_STEP) +]
if { $corner ni $::env(CORNERS) } {
  error "NH_STA_CORNER $corner is not one of the flow's corners $::env(CORNERS)"
}

# OpenSTA needs no LEF, so it links the black boxes from their Liberty models
define_corners $corner
foreach lib $::env(${corner}_LIB_FILES) {
  read_liberty -corner $corner $lib
}

# OpenSTA reads no parameter overrides, so the black-box instances lose theirs
set netlist [open $::env(RESULTS_DIR)/1_2_yosys.v]
set text [read $netlist]
close $netlist
regsub -all {\n(\s+)(\S+) #\((\n\s+\.[^\n]*)+\n\s+\)} $text "\n\\1\\2" text
set netlist [open $::env(OBJECTS_DIR)/1_3_sta.v w]
puts -nonewline $netlist $text
close $netlist

read_verilog $::env(OBJECTS_DIR)/1_3_sta.v
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

# The reset ports are false-pathed (syn/nh_top.sdc), so recovery and removal
# time only the paths inside a design, at nh_top those from the release
# register of its own flops.
set sta_recovery_removal_checks_enabled 1

# report in the sections and order of the flow's post-synthesis report
proc report_section { file title command } {
  set out [open $file a]
  puts $out "\n[string repeat = 74]\n$title\n[string repeat - 74]"
  close $out
  uplevel #0 "$command >> $file"
}

# recovery and removal
# Pins tied off by a tie cell start no path and are counted apart.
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

# the number of endpoints reached and the worst slack, or none
proc worst_slack { delay args } {
  set paths [find_timing_paths -path_delay $delay -group_path_count 100000 -endpoint_path_count 1 {*}$args]
  set worst none
  foreach path $paths {
    set slack [get_property $path slack]
    if { $worst eq "none" || $slack < $worst } {
      set worst $slack
    }
  }
  if { $worst ne "none" } {
    set worst [format %.2f $worst]
  }
  list [llength $paths] $worst
}

proc arrival { pin delay } {
  set path [lindex [find_timing_paths -unconstrained -path_delay $delay -to $pin] 0]
  if { $path eq "" } {
    return none
  }
  format %.2f [get_property [lindex [get_property $path points] end] arrival]
}

# The release registers of nh_top (u_rst_release_<unit>) take the
# synchronizer's output as data, so their setup and hold are given, and
# recovery and removal of the flops each one resets in this netlist. A unit's
# register drives the unit's rst_n, whose arrival is given against the port
# budget that the unit's own run assumes.
proc reset_timing { out } {
  lassign [reset_pins] async_pins tied
  puts $out "recovery removal checks $::sta_recovery_removal_checks_enabled"
  puts $out "asynchronous pins [llength $async_pins]"
  puts $out "tied asynchronous pins $tied"
  foreach {check delay} {recovery max removal min} {
    set timed 0
    set worst none
    if { [llength $async_pins] > 0 } {
      lassign [worst_slack $delay -to $async_pins] timed worst
    }
    puts $out "$check timed pins $timed"
    puts $out "$check slack $worst"
  }

  set releases {}
  foreach register [all_registers -cells] {
    if { [string match u_rst_release_* [get_full_name $register]] } {
      lappend releases [get_full_name $register]
    }
  }
  set releases [lsort $releases]
  if { [llength $releases] > 0 } {
    puts $out "unit budget max [format %.2f $::io_max] min [format %.2f $::io_min]"
  }
  foreach name $releases {
    regexp {^u_rst_release_([a-z]+)/} $name -> unit
    set register [get_cells $name]
    set line "release $unit"
    set data {}
    foreach pin [all_registers -data_pins] {
      if { [string match $name/* [get_full_name $pin]] } {
        lappend data $pin
      }
    }
    foreach {check delay} {setup max hold min} {
      append line " $check [lindex [worst_slack $delay -to $data] 1]"
    }
    foreach {check delay} {recovery max removal min} {
      set worst none
      if { [llength $async_pins] > 0 } {
        set worst [lindex [worst_slack $delay -from $register -to $async_pins] 1]
      }
      append line " $check $worst"
    }
    set port [get_pins -quiet u_$unit/rst_n]
    foreach delay {max min} {
      append line " arrival_$delay [expr {[llength $port] ? [arrival $port $delay] : "none"}]"
    }
    puts $out $line
  }
}

# The worst path from each black box into each, at setup and hold, is added
# to the report, so a failing path between units is seen with its pair.
proc box_pins { box direction } {
  get_pins -quiet -of_objects [get_cells -quiet -filter "ref_name == $box" *] \
    -filter "direction == $direction"
}

proc box_slack { from to delay } {
  set paths [find_timing_paths -path_delay $delay -through [box_pins $from output] \
    -through [box_pins $to input]]
  if { [llength $paths] == 0 } {
    return "-"
  }
  format "%.2f" [get_property [lindex $paths 0] slack]
}

# Reports and models are written under a temporary name and renamed when
# complete, so a run that is killed leaves none behind.
# The report of the setup corner keeps the flow's name, the others are named
# by corner.
if { "report" in $steps } {
  if { $corner eq $::env(CORNER) } {
    set final $::env(REPORTS_DIR)/1_Post_synthesis.rpt
  } else {
    set final $::env(REPORTS_DIR)/1_Post_synthesis_$corner.rpt
  }
  file delete $final
  set report $final.tmp
  close [open $report w]
  set out [open $report a]
  puts $out "\n[string repeat = 74]\nPost synthesis corner\n[string repeat - 74]\nCorner: $corner"
  close $out
  report_section $report "Post synthesis report_tns" "report_tns"
  report_section $report "Post synthesis report_wns" "report_wns"
  report_section $report "Post synthesis report_worst_slack" "report_worst_slack"
  report_section $report "Post synthesis report_checks -path_delay min" \
    "report_checks -path_delay min -fields {slew cap input net fanout} -format full_clock_expanded"
  report_section $report "Post synthesis report_checks -path_delay max" \
    "report_checks -path_delay max -fields {slew cap input net fanout} -format full_clock_expanded"
  report_section $report "Post synthesis worst endpoints -format end" \
    "report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -format end"
  set out [open $report a]
  puts $out "\n[string repeat = 74]\nPost synthesis recovery and removal\n[string repeat - 74]"
  reset_timing $out
  close $out
  report_section $report "Post synthesis report_checks -unconstrained" \
    "report_checks -unconstrained -fields {slew cap input net fanout} -format full_clock_expanded"
  if { "boxes" in $steps } {
    set out [open $report a]
    puts $out "\n[string repeat = 74]\nPost synthesis paths between black boxes\n[string repeat - 74]"
    puts $out [format "%-14s %-14s %12s %12s" from to "setup slack" "hold slack"]
    foreach from $::env(SYNTH_BLACKBOXES) {
      foreach to $::env(SYNTH_BLACKBOXES) {
        set setup [box_slack $from $to max]
        if { $setup ne "-" } {
          puts $out [format "%-14s %-14s %12s %12s" $from $to $setup [box_slack $from $to min]]
        }
      }
    }
    close $out
  }
  file rename -force $report $final
}

# The models leave out the port delays of the SDC, so a path that crosses a
# black box is timed from flop to flop through the level above.
if { "model" in $steps } {
  file mkdir $::env(NH_MODEL_DIR)
  set_clock_latency -source 0 [all_clocks]
  set model $::env(NH_MODEL_DIR)/$::env(DESIGN_NICKNAME)_$corner.lib
  file delete $model
  write_timing_model -scene $corner -library_name $::env(DESIGN_NICKNAME)_$corner $model.tmp
  file rename -force $model.tmp $model
}

# run time in the form of the flow's own logs
set seconds [expr {([clock milliseconds] - $started) / 1000.0}]
puts [format "Elapsed time: %d:%05.2f\[h:\]min:sec." [expr {int($seconds) / 60}] \
  [expr {$seconds - 60 * (int($seconds) / 60)}]]
