# =============================================================================
# cts_io_latency.tcl  Port clock latency from the built clock tree
# =============================================================================

# -----------------------------------------------------------------------------
# Median insertion delay
# -----------------------------------------------------------------------------
# The latest arrival over the corners stands for setup and the earliest for
# hold. The median keeps a few far macros from setting the budget of every
# port.
proc median {values} {
  set sorted [lsort -real $values]
  return [lindex $sorted [expr {[llength $sorted] / 2}]]
}

set late {}
set early {}
foreach pin [all_registers -clock clk -clock_pins] {
  lappend late [get_property $pin arrival_max_rise]
  lappend early [get_property $pin arrival_min_rise]
}

if {[llength $late] == 0} {
  error "cts_io_latency: no clock pin of clk found"
}

set io_late  [median $late]
set io_early [median $early]
set_clock_latency -source -max $io_late [get_clocks clk_io]
set_clock_latency -source -min $io_early [get_clocks clk_io]
puts [format "io latency: clk_io source latency %.1f ps late and %.1f ps early, from %d clock pins" \
  $io_late $io_early [llength $late]]

# -----------------------------------------------------------------------------
# Repair
# -----------------------------------------------------------------------------
# The flow's own repair after clock tree synthesis is skipped in config.mk,
# because it would run before the latency above and buffer every input for
# hold against an ideal port clock. The same steps run here instead.
estimate_parasitics -placement
repair_timing_helper
detailed_placement
check_placement -verbose
