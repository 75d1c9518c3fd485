# =============================================================================
# cts_io_latency.tcl  Port delays from the built clock tree
# =============================================================================
# Run by the flow after clock tree synthesis (POST_CTS_TCL). The engine-domain
# port delays of the constraints count from the ideal edge of the virtual
# clock clk_io. A neighbouring unit's registers sit behind a clock tree of
# similar depth, so here the same budgets are set again, counted from the
# clock's arrival at the partition's median register clock pin. OpenSTA takes
# that arrival at each corner and for early and late paths from the pin
# itself, so setup and hold at WC and BC each see the tree as it is at that
# corner. (One source latency on clk_io cannot do that: OpenSTA uses its
# -max value for every late clock and -min for every early one, so a late
# value from WC and an early one from BC put the WC-to-BC spread of the tree
# into setup and hold of every port path.)

source $::env(AQ_SYN_HOME)/port_delays.tcl

# -----------------------------------------------------------------------------
# Median register clock pin
# -----------------------------------------------------------------------------
# Pins are ordered by their late arrival. The median keeps a few far macros
# from setting the budget of every port.
set pins {}
foreach pin [all_registers -clock clk -clock_pins] {
  lappend pins [list [get_property $pin arrival_max_rise] [get_full_name $pin]]
}
if {[llength $pins] == 0} {
  error "cts_io_latency: no clock pin of clk found"
}
set pins [lsort -real -index 0 $pins]
lassign [lindex $pins [expr {[llength $pins] / 2}]] median_late reference
set reference_pin [get_pins $reference]
set median_early [get_property $reference_pin arrival_min_rise]

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
lassign [aq_domain_ports engine] inputs outputs
if {[llength $inputs] > 0} {
  unset_input_delay -clock clk_io $inputs
}
if {[llength $outputs] > 0} {
  unset_output_delay -clock clk_io $outputs
}
aq_engine_delays clk $reference $::env(AQ_CLK_PERIOD)

puts [format "io latency: engine ports count from %s, clock arrival %.1f ps late and %.1f ps early, median of %d clock pins" \
  $reference $median_late $median_early [llength $pins]]

# -----------------------------------------------------------------------------
# Repair
# -----------------------------------------------------------------------------
# The flow's own repair after clock tree synthesis is skipped in config.mk,
# because it would run before the delays above and buffer every input for
# hold against an ideal port clock. The same steps run here instead. Every
# register-driven output needs a few hold buffers, which in a small partition
# with many ports is more than the repair's default cap of 20 percent of the
# instances, so the cap is raised.
estimate_parasitics -placement
repair_timing_helper -max_buffer_percent 60
detailed_placement
check_placement -verbose
