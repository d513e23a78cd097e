# Timing of a synthesized netlist in OpenSTA, run through the flow's run target
# with its environment. NH_STA_STEP lists the steps: report writes the timing
# report of a design whose units are black boxes, model writes the design's
# own timing models for the level above.

# OpenSTA needs no LEF, so it links the black boxes from their Liberty models
define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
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

# report in the sections and order of the flow's post-synthesis report
proc report_section { file title command } {
  set out [open $file a]
  puts $out "\n[string repeat = 74]\n$title\n[string repeat - 74]"
  close $out
  uplevel #0 "$command >> $file"
}

# Reports and models are written under a temporary name and renamed when
# complete, so a run that is killed leaves none behind.
if { "report" in $::env(NH_STA_STEP) } {
  set final $::env(REPORTS_DIR)/1_Post_synthesis.rpt
  file delete $final
  set report $final.tmp
  close [open $report w]
  report_section $report "Post synthesis report_tns" "report_tns"
  report_section $report "Post synthesis report_wns" "report_wns"
  report_section $report "Post synthesis report_worst_slack" "report_worst_slack"
  report_section $report "Post synthesis report_checks -path_delay min" \
    "report_checks -path_delay min -fields {slew cap input net fanout} -format full_clock_expanded"
  report_section $report "Post synthesis report_checks -path_delay max" \
    "report_checks -path_delay max -fields {slew cap input net fanout} -format full_clock_expanded"
  report_section $report "Post synthesis report_checks -unconstrained" \
    "report_checks -unconstrained -fields {slew cap input net fanout} -format full_clock_expanded"
  file rename -force $report $final
}

# The models leave out the port delays of the SDC, so a path that crosses a
# black box is timed from flop to flop through the level above.
if { "model" in $::env(NH_STA_STEP) } {
  file mkdir $::env(NH_MODEL_DIR)
  set_clock_latency -source 0 [all_clocks]
  foreach corner $::env(CORNERS) {
    file delete $::env(NH_MODEL_DIR)/$::env(DESIGN_NICKNAME)_$corner.lib
  }
  foreach corner $::env(CORNERS) {
    set model $::env(NH_MODEL_DIR)/$::env(DESIGN_NICKNAME)_$corner.lib
    write_timing_model -scene $corner -library_name $::env(DESIGN_NICKNAME)_$corner $model.tmp
  }
  foreach corner $::env(CORNERS) {
    set model $::env(NH_MODEL_DIR)/$::env(DESIGN_NICKNAME)_$corner.lib
    file rename -force $model.tmp $model
  }
}
