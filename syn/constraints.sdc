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

# Ports of the engine domain are timed against a virtual copy of clk. Its
# source latency stays at zero while clocks are ideal. After clock tree
# synthesis syn/cts_io_latency.tcl sets it to the partition's own median
# insertion delay, because the neighbouring units' registers sit behind a
# tree of similar depth, and a budget from the ideal edge would otherwise
# lose the whole insertion delay on every output.
create_clock -name clk_io -period $clk_period

set has_fe_clk [expr {[llength [get_ports -quiet fe_clk]] > 0}]
if {$has_fe_clk} {
  create_clock -name fe_clk -period $fe_clk_period [get_ports fe_clk]
}

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
# Every port is timed against the clock of its domain, and ports named fe_
# belong to fe_clk. The outside logic gets 40 percent of a cycle. The minimum
# delays are absolute, in picoseconds: inputs change no sooner than 100 ps
# after the edge, and the receiver of an output needs 50 ps of hold.
set input_max  0.40
set output_max 0.40
set input_min  100
set output_min -50

proc port_domains {ports} {
  set clk_ports {}
  set fe_ports {}
  foreach port $ports {
    if {[string match fe_* [get_full_name $port]]} {
      lappend fe_ports $port
    } else {
      lappend clk_ports $port
    }
  }
  return [list $clk_ports $fe_ports]
}

lassign [port_domains [all_inputs -no_clocks]] clk_inputs fe_inputs
lassign [port_domains [all_outputs]] clk_outputs fe_outputs

foreach {clock period inputs outputs} [list clk_io $clk_period $clk_inputs $clk_outputs \
                                            fe_clk $fe_clk_period $fe_inputs $fe_outputs] {
  if {[llength $inputs] > 0} {
    set_input_delay -clock $clock -max [expr {$input_max * $period}] $inputs
    set_input_delay -clock $clock -min $input_min $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -clock $clock -max [expr {$output_max * $period}] $outputs
    set_output_delay -clock $clock -min $output_min $outputs
  }
}

# -----------------------------------------------------------------------------
# Partition port budgets
# -----------------------------------------------------------------------------
# A partition laid out alone sees its neighbours only through the default
# budgets above. Where a port is driven straight from a register, or ends in
# a short path, in the full design, it gets that budget here instead, so the
# logic inside keeps the share of the cycle that it has in aq_top.
proc port_budget {ports input_fraction output_fraction} {
  global clk_period
  set inputs  [get_ports -quiet $ports -filter "direction == input"]
  set outputs [get_ports -quiet $ports -filter "direction == output"]
  if {[llength $inputs] > 0 && $input_fraction ne ""} {
    set_input_delay -clock clk_io -max [expr {$input_fraction * $clk_period}] $inputs
  }
  if {[llength $outputs] > 0 && $output_fraction ne ""} {
    set_output_delay -clock clk_io -max [expr {$output_fraction * $clk_period}] $outputs
  }
}

switch -- $::env(DESIGN_NAME) {
  aq_spectrum_store_flat {
    # The read fields come straight from sequencer registers, and the read
    # settings pass only the sequencer's source mux before the transform's
    # exponent register.
    port_budget {cmd_read_slot* cmd_read_shift*} 0.10 ""
    port_budget {cmd_src_exp* cmd_read_sat} "" 0.25
  }
  aq_store_cmul {
    # The operands and the shift amount come straight from the store's read
    # registers
    port_budget {x_re* x_im* c_re* c_im* amount*} 0.10 ""
  }
  aq_detect_result {
    # The threshold ratio is a register of aq_detect, loaded at job start
    port_budget {ratio*} 0.10 ""
  }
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
