# slow-corner timing of the synthesized netlist, run by OpenSTA inside the flow environment

# the asap7 libraries have timing groups on output pins, which OpenSTA warns about (1212)
suppress_msg 1212

foreach lib $::env(WC_LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(RESULTS_DIR)/1_2_yosys.v
link_design $::env(DESIGN_NAME)
read_sdc $::env(RESULTS_DIR)/1_synth.sdc

# the reset trees are built during placement, so before it only data pins are timed
set sta_recovery_removal_checks_enabled 0

set reports $::env(REPORTS_DIR)
set path_count 50

# one line per endpoint with the slowest stage of the path, because high-fanout nets are not
# buffered until placement and a single such stage can dominate a short path
proc path_summary {paths} {
  set lines [list [format "%9s %9s %6s %9s  %s" slack arrival stages slowest \
    "startpoint -> endpoint (slowest stage output)"]]
  foreach path $paths {
    set points [get_property $path points]
    set previous 0.0
    set slowest 0.0
    set slowest_pin ""
    foreach point $points {
      set arrival [get_property $point arrival]
      if {$arrival - $previous > $slowest} {
        set slowest [expr {$arrival - $previous}]
        set slowest_pin [get_full_name [get_property $point pin]]
      }
      set previous $arrival
    }
    lappend lines [format "%9.1f %9.1f %6d %9.1f  %s -> %s (%s)" \
      [get_property $path slack] $previous [expr {[llength $points] / 2}] $slowest \
      [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]] $slowest_pin]
  }
  return $lines
}

# the path objects are only valid until the next report, so the summary is formatted first
set summary [path_summary [find_timing_paths -path_delay max -group_path_count $path_count \
  -endpoint_path_count 1]]
set channel [open $reports/synth_timing_summary.rpt w]
puts $channel [join $summary "\n"]
close $channel

report_checks -path_delay max -group_path_count $path_count -endpoint_path_count 1 \
  -fields {slew cap fanout} -digits 1 > $reports/synth_timing_paths.rpt
report_checks -path_delay min -group_path_count 10 -digits 1 > $reports/synth_timing_hold.rpt
report_check_types -max_slew -max_capacitance -violators -digits 1 \
  > $reports/synth_timing_drv.rpt

# console summary
set cells [get_cells *]
set macros [get_cells -filter "ref_name =~ fake*" *]
puts "cells: [llength $cells] ([llength $macros] macros)"
report_worst_slack -max -digits 1
report_tns -digits 1
puts [join [lrange $summary 0 10] "\n"]
puts "reports in $reports/synth_timing_*.rpt"
