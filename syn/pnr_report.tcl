# =============================================================================
# pnr_report.tcl  Routed layout figures and pass check at both corners
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl

set top      $::env(DESIGN_NAME)
set failures {}

proc fail {message} {
  global failures
  lappend failures $message
  puts "FAIL: $message"
}

# A missing input ends the check at once, as no figure can stand without it
proc need_file {path} {
  if {![file exists $path]} {
    puts "FAIL: missing $path"
    puts "RESULT: pnr $::top fail"
    exit 1
  }
  return $path
}

proc ps {seconds} {
  return [format "%.1f" [expr {$seconds * 1e12}]]
}

need_file $::env(RESULTS_DIR)/6_final.odb
need_file $::env(RESULTS_DIR)/6_final.sdc
set spef [need_file $::env(RESULTS_DIR)/6_final.spef]
set route_log [need_file $::env(LOG_DIR)/5_2_route.log]
set drc_report [need_file $::env(REPORTS_DIR)/5_route_drc.rpt]

load_design 6_final.odb 6_final.sdc
read_spef $spef
set_propagated_clock [all_clocks]

# -----------------------------------------------------------------------------
# Size
# -----------------------------------------------------------------------------
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set physical_only [find_physical_only_masters]
set hard_blocks [expr {[info exists ::env(BLOCKS)] ? $::env(BLOCKS) : {}}]
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
set block_count [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical_only [$master getName]] >= 0} {
    continue
  }
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
    if {[lsearch -exact $hard_blocks [$master getName]] >= 0} {
      dict incr block_count [$master getName]
    }
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set die [$block getDieArea]
set die_area [expr {double([$die dx]) * [$die dy] / ($dbu * $dbu)}]
puts [format "FIGURE: pnr %s standard cells %d, macros %d" $top $cells $macros]
puts [format "FIGURE: pnr %s area %.0f um2 (standard cells %.0f, macros %.0f), die %.0f um2" \
  $top [expr {$cell_area + $macro_area}] $cell_area $macro_area $die_area]

# -----------------------------------------------------------------------------
# Hard blocks
# -----------------------------------------------------------------------------
# A block is timed here only through its abstract, a Liberty model per
# corner, and its own run checks the paths inside it. A block without an
# instance or without a model at every corner fails.
foreach name $hard_blocks {
  set count [expr {[dict exists $block_count $name] ? [dict get $block_count $name] : 0}]
  set models [llength [get_lib_cells -quiet */$name]]
  puts [format "FIGURE: pnr %s block %s instances %d, timing models %d" $top $name $count $models]
  if {$count == 0} {
    fail "block $name has no instance"
  }
  if {$models < [llength $::env(CORNERS)]} {
    fail "block $name has $models timing models for corners $::env(CORNERS)"
  }
}

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------
# A signal net with two or more pins needs a wire
set to_route 0
set routed 0
set open_nets {}
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr to_route
  if {[$net getWire] ne "NULL"} {
    incr routed
  } elseif {[llength $open_nets] < 10} {
    lappend open_nets [$net getName]
  }
}
puts [format "FIGURE: pnr %s routed nets %d of %d" $top $routed $to_route]
if {$to_route == 0 || $routed != $to_route} {
  fail "[expr {$to_route - $routed}] nets without a route: $open_nets"
}

# The router prints the count after every iteration, and the last one stands
set violations ""
set stream [open $route_log]
while {[gets $stream line] >= 0} {
  if {[regexp {Number of violations = ([0-9]+)} $line -> count]} {
    set violations $count
  }
}
close $stream
if {$violations eq ""} {
  fail "no violation count in $route_log"
  set violations "unknown"
}
set stream [open $drc_report]
set markers [regexp -all -line {^\s*violation type:} [read $stream]]
close $stream
puts [format "FIGURE: pnr %s router DRC violations %s (log), %d (report)" $top $violations \
  $markers]
if {$violations ne "0" || $markers != 0} {
  fail "router DRC violations"
}

# -----------------------------------------------------------------------------
# Clock periods
# -----------------------------------------------------------------------------
# A layout that meets timing at another period than the build's is no pass
source $::env(AQ_SYN_HOME)/clock_periods.tcl
lassign [aq_clock_periods] periods period_errors
foreach entry $periods {
  lassign $entry clock_name period expected
  if {$period ne ""} {
    puts [format "FIGURE: pnr %s clock %s period %.0f ps" $top $clock_name $period]
  }
}
foreach message $period_errors {
  fail $message
}

# -----------------------------------------------------------------------------
# Timing per corner
# -----------------------------------------------------------------------------
foreach corner_name $::env(CORNERS) {
  set scene [sta::find_scene $corner_name]
  if {$scene eq "NULL" || $scene eq ""} {
    fail "no corner $corner_name"
    continue
  }
  foreach {check min_max} {setup max hold min} {
    set worst [sta::worst_slack_scene $scene $min_max]
    if {$worst > 1e29} {
      fail "no $check path at $corner_name"
      continue
    }
    set tns [sta::total_negative_slack_scene_cmd $scene $min_max]
    set ends [find_timing_paths -path_delay $min_max -corner $corner_name -slack_max 0 \
      -group_path_count 100000 -endpoint_path_count 1]
    puts [format "FIGURE: pnr %s %s at %s worst slack %s ps, TNS %s ps, failing endpoints %d" \
      $top $check $corner_name [ps $worst] [ps $tns] [llength $ends]]
    if {$worst < 0} {
      fail "$check slack [ps $worst] ps at $corner_name"
      foreach path_end [lrange $ends 0 9] {
        puts [format "PATH %s %s %10.1f  %s -> %s" $check $corner_name \
          [get_property $path_end slack] \
          [get_full_name [get_property $path_end startpoint]] \
          [get_full_name [get_property $path_end endpoint]]]
      }
    }
  }
}

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
# A port timed for setup and hold launches or ends a path of each kind. Only
# a port that synthesis left without a load has no path to look for.
set timed 0
set unloaded {}
set constant {}
set untimed {}
set clock_ports [get_ports -quiet {clk fe_clk}]
foreach port [concat [all_inputs] [all_outputs]] {
  if {[lsearch -exact $clock_ports $port] >= 0} {
    continue
  }
  set name [get_full_name $port]
  set input [expr {[get_property $port direction] eq "input"}]
  set option [expr {$input ? "-from" : "-to"}]

  # OpenSTA finds no net of a port, so the cell pins come from the database
  set bterm [$block findBTerm $name]
  set net [expr {$bterm eq "NULL" ? "NULL" : [$bterm getNet]}]
  set loads 0
  set ties 0
  if {$net ne "NULL"} {
    foreach iterm [$net getITerms] {
      if {$input ? [$iterm isInputSignal] : [$iterm isOutputSignal]} {
        incr loads
        if {[string match TIE* [[[$iterm getInst] getMaster] getName]]} {
          incr ties
        }
      }
    }
  }
  if {$loads == 0} {
    lappend unloaded $name
    continue
  }

  # A constant output has no path to time
  if {$ties == $loads} {
    lappend constant $name
    continue
  }
  set missing {}
  foreach min_max {max min} {
    if {[llength [find_timing_paths $option $port -path_delay $min_max]] == 0} {
      lappend missing $min_max
    }
  }
  if {[llength $missing] > 0} {
    lappend untimed "$name ([join $missing /])"
  } else {
    incr timed
  }
}
puts [format "FIGURE: pnr %s ports with minimum and maximum delays %d, constant %d, unconnected %d, untimed %d" \
  $top $timed [llength $constant] [llength $unloaded] [llength $untimed]]
if {[llength $constant] > 0} {
  puts "constant ports: [lrange $constant 0 19]"
}
if {[llength $unloaded] > 0} {
  puts "unconnected ports: [lrange $unloaded 0 19]"
}
if {[llength $untimed] > 0} {
  fail "ports without a minimum or maximum delay: [lrange $untimed 0 19]"
}

# -----------------------------------------------------------------------------
# Clock crossings
# -----------------------------------------------------------------------------
# The written constraints name the registers, so the source constraints are
# read again on the routed netlist to count what each crossing pattern finds.
# The timing figures above are already reported.
if {[llength [get_clocks -quiet fe_clk]] > 0} {
  source $::env(SDC_FILE)
  if {![info exists ::aq_crossings] || [dict size $::aq_crossings] == 0} {
    fail "fe_clk is present but the constraints bound no crossing"
  } else {
    dict for {name count} $::aq_crossings {
      puts [format "FIGURE: pnr %s crossing %s registers %d" $top $name $count]
      if {$count == 0} {
        fail "crossing $name found no registers"
      }
    }
  }
}

# -----------------------------------------------------------------------------
# Verdict
# -----------------------------------------------------------------------------
if {[llength $failures] > 0} {
  puts "RESULT: pnr $top fail, [llength $failures] checks failed"
  exit 1
}
puts "RESULT: pnr $top pass"
exit 0
