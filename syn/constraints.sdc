# =============================================================================
# constraints.sdc  Clocks, port delays and clock crossings
# =============================================================================

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------
# ASAP7 Liberty time is in picoseconds
set clk_period    $::env(AQ_CLK_PERIOD)
set fe_clk_period $::env(AQ_FE_CLK_PERIOD)

create_clock -name clk -period $clk_period [get_ports clk]

# Ports of the engine domain are timed against a virtual copy of clk while
# clocks are ideal. After clock tree synthesis syn/cts_io_latency.tcl times
# them from the clock's arrival at the partition's median register instead,
# because the neighbouring units' registers sit behind a tree of similar
# depth, and a budget from the ideal edge would otherwise lose the whole
# insertion delay on every output.
create_clock -name clk_io -period $clk_period

set has_fe_clk [expr {[llength [get_ports -quiet fe_clk]] > 0}]
if {$has_fe_clk} {
  create_clock -name fe_clk -period $fe_clk_period [get_ports fe_clk]
}

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
# The budgets are in syn/port_delays.tcl, which syn/cts_io_latency.tcl
# sources again after clock tree synthesis. Here the engine-domain ports
# count from the ideal edge of clk_io, and the front-end ports from fe_clk.
source $::env(AQ_SYN_HOME)/port_delays.tcl

aq_engine_delays clk_io "" $clk_period

if {$has_fe_clk} {
  lassign [aq_domain_ports fe] fe_inputs fe_outputs
  aq_default_delays fe_clk "" $fe_clk_period $fe_inputs $fe_outputs
}

# -----------------------------------------------------------------------------
# Clock crossings
# -----------------------------------------------------------------------------
# The clocks are asynchronous. Paths between them stay timed (-allow_paths),
# so a crossing that no exception below names shows up as a violation instead
# of passing unseen. OpenSTA has no -datapath_only, so each bound is a
# set_max_delay that ignores clock latency, plus a false path for hold, which
# is what -datapath_only means.
if {$has_fe_clk} {
  set_clock_groups -asynchronous -allow_paths -group {clk clk_io} -group fe_clk

  # Registers of one clock whose name matches a pattern
  proc crossing_cells {clock pattern} {
    set cells {}
    foreach cell [all_registers -cells -clock $clock] {
      if {[string match $pattern [get_full_name $cell]]} {
        lappend cells $cell
      }
    }
    return $cells
  }

  # Each bound records how many registers it found, so a renamed register
  # shows up as a count of zero in the reports instead of an unbounded path
  set ::aq_crossings [dict create]

  proc bound_crossing {name from_clock to_cells delay} {
    dict set ::aq_crossings $name [llength $to_cells]
    puts "crossing $name: [llength $to_cells] registers"
    if {[llength $to_cells] > 0} {
      set_max_delay $delay -ignore_clock_latency -from [get_clocks $from_clock] -to $to_cells
      set_false_path -hold -from [get_clocks $from_clock] -to $to_cells
    }
  }

  # Sample FIFO write pointer, Gray coded. Its bits must land within one
  # engine period of each other, or the synchronizer could take two steps of
  # the pointer in one sample.
  bound_crossing wr_gray fe_clk [crossing_cells clk *.u_wr_gray_sync.stage*] $clk_period

  # Sample FIFO read pointer, Gray coded, bounded for the same reason. The
  # read side can step once per engine clock, so the engine period is the
  # bound although the capturing clock is slower.
  bound_crossing rd_gray clk [crossing_cells fe_clk *.u_rd_gray_sync.stage*] $clk_period

  # Capture run flag and Gray-coded stream generation, bounded like a
  # pointer because the generation is read as a two-bit Gray count.
  bound_crossing stream clk [crossing_cells fe_clk *.u_stream_sync.stage*] $clk_period

  # Sample FIFO reset handshake flags. Each is a level held until the other
  # side answers, and the bound keeps the handshake latency known.
  bound_crossing wr_flags fe_clk [crossing_cells clk *.u_wr_flags_sync.stage*] $clk_period
  bound_crossing rd_flags clk [crossing_cells fe_clk *.u_rd_flags_sync.stage*] $clk_period

  # Sample FIFO storage, read without a register on the engine side. A word
  # is read only after its write pointer has crossed two synchronizer stages,
  # so settling within one engine period is safe.
  set fifo_words [crossing_cells fe_clk *u_fifo.slot*]
  dict set ::aq_crossings fifo_words [llength $fifo_words]
  puts "crossing fifo_words: [llength $fifo_words] registers"
  if {[llength $fifo_words] > 0} {
    set_max_delay $clk_period -ignore_clock_latency -from $fifo_words -to [get_clocks clk]
    set_false_path -hold -from $fifo_words -to [get_clocks clk]
  }
}
