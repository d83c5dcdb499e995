# exit status 1 when a file, figure or line cannot be read, 2 when the layout fails a criterion

proc fail {message} {
  puts stderr "pnr_report: $message"
  exit 1
}

proc read_text {path} {
  if {![file isfile $path]} {
    fail "$path not found"
  }
  set channel [open $path]
  set text [read $channel]
  close $channel
  return $text
}

# the metrics files hold one "key": value pair a line, and a key reported twice keeps its last value
proc metric {path key} {
  set values [regexp -all -inline -line "^\\s*\"$key\": (\[^,\]*),?\$" [read_text $path]]
  if {$values eq ""} {
    fail "$path: no $key"
  }
  set value [lindex $values end]
  if {![string is double -strict $value]} {
    fail "$path: $key is '$value'"
  }
  return $value
}

set logs $::env(LOG_DIR)
set results $::env(RESULTS_DIR)
set period [string trim [read_text $results/clock_period.txt]]
if {![string is double -strict $period]} {
  fail "$results/clock_period.txt holds '$period'"
}

# wall time and peak memory of each step
set usage {}
foreach log [lsort [glob -nocomplain -directory $logs {[0-9]_*.log}]] {
  if {[string match *.tmp.log $log]} {
    fail "$log: step did not finish"
  }
  set lines [regexp -all -inline -line {^Elapsed time:.*$} [read_text $log]]
  if {$lines eq ""} {
    fail "$log: no elapsed time line"
  }
  set seconds 0.0
  set peak 0
  foreach line $lines {
    set pattern {^Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\. .* Peak memory: (\d+)KB\.$}
    if {![regexp $pattern $line -> hours minutes secs kilobytes]} {
      fail "$log: cannot parse '$line'"
    }
    set hours [expr {$hours eq "" ? 0 : $hours}]
    set seconds [expr {$seconds + 3600 * $hours + 60 * $minutes + $secs}]
    set peak [expr {max($peak, $kilobytes)}]
  }
  lappend usage [list [file rootname [file tail $log]] $seconds $peak]
}
if {$usage eq ""} {
  fail "no step logs in $logs"
}

# routing
set drc [metric $logs/5_2_route.json detailedroute__route__drc_errors]
set area [metric $logs/6_report.json finish__design__instance__area]
set cells [metric $logs/6_report.json finish__design__instance__count]

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set routed 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}

# timing at each corner on the extracted parasitics
if {![file isfile $results/6_final.spef]} {
  fail "$results/6_final.spef not found"
}
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]
# the register to register slack leaves out the port budgets, which decide a unit laid out alone
set timing {}
foreach corner $::env(CORNERS) {
  set paths [find_timing_paths -from [all_registers -clock_pins] -to [all_registers -data_pins] \
    -path_delay max -corner $corner -group_path_count 1]
  if {$paths eq ""} {
    fail "no register to register path at $corner"
  }
  # read before the next timing query, which frees the path
  set internal [get_property [lindex $paths 0] slack]
  lappend timing [list $corner \
    [sta::worst_slack -corner $corner -max] \
    [sta::total_negative_slack -corner $corner -max] \
    [sta::worst_slack -corner $corner -min] \
    $internal]
}

puts "$::env(DESIGN_NAME) ($::env(FLOW_VARIANT)), clock period $period ps"
puts [format "  %-24s %10s %10s" step minutes "peak MB"]
foreach step $usage {
  lassign $step name seconds peak
  puts [format "  %-24s %10.1f %10.0f" $name [expr {$seconds / 60}] [expr {$peak / 1024.0}]]
}
puts [format "  %-24s %10d" "nets routed" $routed]
puts [format "  %-24s %10d" "nets unrouted" $unrouted]
puts [format "  %-24s %10d" "drc violations" [expr {int($drc)}]]
puts [format "  %-24s %10s %10s %10s %10s" corner "setup wns" "setup tns" "hold ws" "reg to reg"]
foreach row $timing {
  lassign $row corner setup tns hold internal
  puts [format "  %-24s %10.1f %10.1f %10.1f %10.1f" $corner $setup $tns $hold $internal]
}
puts [format "  %-24s %10.1f" "area, um2" $area]
puts [format "  %-24s %10d" cells [expr {int($cells)}]]

set failed {}
if {$unrouted != 0} {
  lappend failed "unrouted nets"
}
if {$drc != 0} {
  lappend failed "drc violations"
}
foreach row $timing {
  lassign $row corner setup tns hold internal
  if {$setup < 0} {
    lappend failed "setup at $corner"
  }
  if {$hold < 0} {
    lappend failed "hold at $corner"
  }
}
if {$failed ne ""} {
  puts "pnr_report: failed ([join $failed {, }])"
  exit 2
}
puts "pnr_report: passed"
exit 0
