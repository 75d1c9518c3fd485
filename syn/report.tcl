# =============================================================================
# report.tcl  Post-synthesis size, timing and clock period check
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set top        $::env(DESIGN_NAME)
set path_count [expr {[info exists ::env(AQ_REPORT_PATHS)] ? $::env(AQ_REPORT_PATHS) : 40}]

# Slack commands answer in seconds, path properties in picoseconds
proc ps {seconds} {
  return [format "%.1f" [expr {$seconds * 1e12}]]
}

# -----------------------------------------------------------------------------
# Size
# -----------------------------------------------------------------------------
set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
puts [format "FIGURE: synth %s standard cells %d, macros %d" $top $cells $macros]
puts [format "FIGURE: synth %s area %.0f um2 (standard cells %.0f, macros %.0f)" $top \
  [expr {$cell_area + $macro_area}] $cell_area $macro_area]

# -----------------------------------------------------------------------------
# Clock periods
# -----------------------------------------------------------------------------
# The clock periods are the only pass condition of synthesis. Negative slack
# before placement is reported below and does not fail the run.
source $::env(AQ_SYN_HOME)/clock_periods.tcl
lassign [aq_clock_periods] periods period_errors
foreach entry $periods {
  lassign $entry clock_name period expected
  if {$period ne ""} {
    puts [format "FIGURE: synth %s clock %s period %.0f ps" $top $clock_name $period]
  }
}
foreach message $period_errors {
  puts "FAIL: $message"
}

# -----------------------------------------------------------------------------
# Timing
# -----------------------------------------------------------------------------
# Synchronous resets fan out unbuffered until placement, so paths from the
# reset ports are reported apart and left out of the figures.
set reset_ports [get_ports -quiet {rst_n fe_rst_n}]
if {[llength $reset_ports] > 0} {
  set reset_ends [find_timing_paths -path_delay max -from $reset_ports -sort_by_slack]
  if {[llength $reset_ends] > 0} {
    puts [format "reset ports: worst setup slack %s ps, left out until placement" \
      [format "%.1f" [get_property [lindex $reset_ends 0] slack]]]
  }
  set_false_path -from $reset_ports
}

set clk_period [get_property [get_clocks clk] period]
set worst_setup [sta::worst_slack_cmd max]
if {$worst_setup > 1e29} {
  puts "no timing path found"
} else {
  puts [format "FIGURE: synth %s worst setup slack %s ps at WC, clk period %.0f ps" $top \
    [ps $worst_setup] $clk_period]
  puts [format "FIGURE: synth %s setup TNS %s ps at WC, %d failing endpoints" $top \
    [ps [sta::total_negative_slack_cmd max]] [sta::endpoint_violation_count max]]
  puts [format "FIGURE: synth %s worst hold slack %s ps at BC, ideal clocks" $top \
    [ps [sta::worst_slack_cmd min]]]
  set hold_end [lindex [find_timing_paths -path_delay min -corner BC -sort_by_slack] 0]
  if {$hold_end ne ""} {
    puts [format "worst hold path before clock tree and hold repair: %s -> %s" \
      [get_full_name [get_property $hold_end startpoint]] \
      [get_full_name [get_property $hold_end endpoint]]]
  }
}

# -----------------------------------------------------------------------------
# Failing paths
# -----------------------------------------------------------------------------
# Logic levels count the cells between the launching register or port and the
# endpoint. The largest fanout on the path tells a net that placement will
# buffer from logic that needs another pipeline stage.
proc path_shape {path_end} {
  set start_inst [[get_property $path_end startpoint] instance]
  set levels 0
  set fanout 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {[get_property $pin direction] ne "output"} {
      continue
    }
    set loads [llength [get_pins -quiet -of_objects [get_nets -of_objects $pin] -filter "direction == input"]]
    set fanout [expr {max($fanout, $loads)}]
    set inst [$pin instance]
    if {$inst ne "NULL" && $inst ne "" && $inst ne $start_inst} {
      incr levels
    }
  }
  return [list $levels $fanout]
}

# Register name without the bit index and the synthesis suffix
proc register_name {pin} {
  set name [get_full_name $pin]
  regsub {\$_[A-Z0-9_]+_(/[A-Z0-9]+)?$} $name {} name
  regsub {/[A-Z0-9]+$} $name {} name
  regsub -all {\[[0-9]+\]} $name {} name
  return $name
}

# Path ends are read before any other timing query, which would free them
set failing [sta::endpoint_violation_count max]
set path_ends [find_timing_paths -path_delay max -corner WC -group_path_count $path_count \
  -endpoint_path_count 1 -sort_by_slack -slack_max 0]
puts [format "failing paths at WC, worst %d of %d endpoints:" [llength $path_ends] $failing]
puts [format "%15s %6s %6s  %s -> %s" "slack ps" "levels" "fanout" "startpoint" "endpoint"]
foreach path_end $path_ends {
  lassign [path_shape $path_end] levels fanout
  puts [format "PATH %10.1f %6d %6d  %s -> %s" [get_property $path_end slack] $levels $fanout \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]]
}

# Failing register pairs over all failing endpoints
set pairs [dict create]
foreach path_end [find_timing_paths -path_delay max -corner WC -group_path_count 100000 \
    -endpoint_path_count 1 -sort_by_slack -slack_max 0] {
  set key "[register_name [get_property $path_end startpoint]] -> [register_name [get_property $path_end endpoint]]"
  set slack [get_property $path_end slack]
  lassign [path_shape $path_end] levels fanout
  if {[dict exists $pairs $key]} {
    lassign [dict get $pairs $key] worst count most widest
    dict set pairs $key [list [expr {min($worst, $slack)}] [expr {$count + 1}] \
      [expr {max($most, $levels)}] [expr {max($widest, $fanout)}]]
  } else {
    dict set pairs $key [list $slack 1 $levels $fanout]
  }
}
set ranked {}
dict for {key value} $pairs {
  lappend ranked [list [lindex $value 0] $key]
}
puts "failing register pairs (worst slack ps, endpoints, most levels, largest fanout):"
foreach entry [lsort -real -index 0 $ranked] {
  set key [lindex $entry 1]
  lassign [dict get $pairs $key] worst count most widest
  puts [format "PAIR %10.1f %6d %4d %6d  %s" $worst $count $most $widest $key]
}

# -----------------------------------------------------------------------------
# Verdict
# -----------------------------------------------------------------------------
if {[llength $period_errors] > 0} {
  puts "RESULT: synth $top fail, [llength $period_errors] checks failed"
  exit 1
}
puts "RESULT: synth $top pass"
exit 0
