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
# time only the paths inside a design, which at nh_top run from the
# synchronizer to the release registers.
set sta_recovery_removal_checks_enabled 1

# report in the sections and order of the flow's post-synthesis report
proc report_section { file title command } {
  set out [open $file a]
  puts $out "\n[string repeat = 74]\n$title\n[string repeat - 74]"
  close $out
  uplevel #0 "$command >> $file"
}

# Worst recovery and removal slack over the asynchronous pins, and the two
# slacks of each release register, which a pin without a timed path reports
# as untimed.
# A set or reset pin tied off by a tie cell starts no path and is left out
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

proc reset_slack { pins delay } {
  set paths [find_timing_paths -path_delay $delay -to $pins -group_path_count [llength $pins] \
    -endpoint_path_count 1]
  set worst ""
  foreach path $paths {
    set slack [get_property $path slack]
    if { $worst eq "" || $slack < $worst } {
      set worst $slack
    }
  }
  list [llength $paths] $worst
}

proc reset_timing { out } {
  lassign [reset_pins] async_pins tied
  puts $out "recovery removal checks $::sta_recovery_removal_checks_enabled"
  puts $out "asynchronous pins [llength $async_pins]"
  puts $out "tied asynchronous pins $tied"
  foreach {check delay} {recovery max removal min} {
    set timed 0
    set worst ""
    if { [llength $async_pins] > 0 } {
      lassign [reset_slack $async_pins $delay] timed worst
    }
    puts $out "$check timed pins $timed"
    if { $worst eq "" } {
      puts $out "$check slack none"
    } else {
      puts $out "$check slack [format %.2f $worst]"
    }
  }
  foreach pin $async_pins {
    set name [get_full_name $pin]
    if { ![string match u_rst_release_* $name] } {
      continue
    }
    set line "release $name"
    foreach {check delay} {recovery max removal min} {
      lassign [reset_slack $pin $delay] timed worst
      if { $timed > 0 } {
        append line " $check [format %.2f $worst]"
      } else {
        append line " $check untimed"
      }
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
