# =============================================================================
# port_delays.tcl  Port delays of the engine and front-end domains
# =============================================================================
# Sourced by constraints.sdc with ideal clocks, and again by cts_io_latency.tcl
# once the clock tree is built, so that both set the same budgets.

# -----------------------------------------------------------------------------
# Default budgets
# -----------------------------------------------------------------------------
# Every port is timed against the clock of its domain, and ports named fe_
# belong to fe_clk. The outside logic gets 40 percent of a cycle. The minimum
# delays are absolute, in picoseconds, and make one contract across a
# partition boundary: an output holds its value for 50 ps after the edge, and
# an input is taken to change no sooner than 50 ps after it. The flow sources
# the hook inside a procedure, so these are named globals.
set ::aq_input_max  0.40
set ::aq_output_max 0.40
set ::aq_input_min  50
set ::aq_output_min -50

proc aq_port_domains {ports} {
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

# Inputs other than clocks, and outputs, of one domain (engine or fe)
proc aq_domain_ports {domain} {
  set index [expr {$domain eq "fe" ? 1 : 0}]
  set inputs  [lindex [aq_port_domains [all_inputs -no_clocks]] $index]
  set outputs [lindex [aq_port_domains [all_outputs]] $index]
  return [list $inputs $outputs]
}

# The reference pin, when given, is a clock pin of the partition's own tree:
# the delays then count from the clock's arrival at that pin, at each corner
# and for early and late paths alike
proc aq_delay_args {clock reference} {
  set args [list -clock $clock]
  if {$reference ne ""} {
    lappend args -reference_pin $reference
  }
  return $args
}

proc aq_default_delays {clock reference period inputs outputs} {
  set args [aq_delay_args $clock $reference]
  if {[llength $inputs] > 0} {
    set_input_delay {*}$args -max [expr {$::aq_input_max * $period}] $inputs
    set_input_delay {*}$args -min $::aq_input_min $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay {*}$args -max [expr {$::aq_output_max * $period}] $outputs
    set_output_delay {*}$args -min $::aq_output_min $outputs
  }
}

# -----------------------------------------------------------------------------
# Partition port budgets
# -----------------------------------------------------------------------------
# A partition laid out alone sees its neighbours only through the default
# budgets above. Where a port is driven straight from a register, or ends in
# a short path, in the full design, it gets that budget here instead, so the
# logic inside keeps the share of the cycle that it has in aq_top.
proc aq_port_budget {clock reference period ports input_fraction output_fraction} {
  set args    [aq_delay_args $clock $reference]
  set inputs  [get_ports -quiet $ports -filter "direction == input"]
  set outputs [get_ports -quiet $ports -filter "direction == output"]
  if {[llength $inputs] > 0 && $input_fraction ne ""} {
    set_input_delay {*}$args -max [expr {$input_fraction * $period}] $inputs
  }
  if {[llength $outputs] > 0 && $output_fraction ne ""} {
    set_output_delay {*}$args -max [expr {$output_fraction * $period}] $outputs
  }
}

proc aq_partition_budgets {clock reference period} {
  switch -- $::env(DESIGN_NAME) {
    aq_spectrum_store_flat {
      # The read fields come straight from sequencer registers, and the read
      # settings pass only the sequencer's source mux before the transform's
      # exponent register.
      aq_port_budget $clock $reference $period {cmd_read_slot* cmd_read_shift*} 0.10 ""
      aq_port_budget $clock $reference $period {cmd_src_exp* cmd_read_sat} "" 0.25
    }
    aq_store_cmul {
      # The operands and the shift amount come straight from the store's read
      # registers
      aq_port_budget $clock $reference $period {x_re* x_im* c_re* c_im* amount*} 0.10 ""
    }
    aq_xf_cmul {
      # The data come straight from the Winograd core's output registers or
      # the radix-2 kernel's operand registers, and the twiddles and the unit
      # flag from the kernel's twiddle registers
      aq_port_budget $clock $reference $period {in_re* in_im* in_twiddle_re* in_twiddle_im* in_unity} 0.10 ""
    }
    aq_detect_lane {
      # The lane beat comes straight from the beat registers of aq_detect
      aq_port_budget $clock $reference $period {in_re* in_im*} 0.10 ""
    }
    aq_detect_result {
      # The threshold ratio is a register of aq_detect, loaded at job start
      aq_port_budget $clock $reference $period {ratio*} 0.10 ""
    }
    aq_capture_flat {
      # The snapshot request is the AND of two registers of the replica's
      # word fetch, request_valid and code_words, so it arrives early in the
      # cycle; the grant goes back into the fetch's round robin and keeps
      # the default output budget.
      aq_port_budget $clock $reference $period {snap_req} 0.10 ""
    }
  }
}

# -----------------------------------------------------------------------------
# All engine-domain delays
# -----------------------------------------------------------------------------
proc aq_engine_delays {clock reference period} {
  lassign [aq_domain_ports engine] inputs outputs
  aq_default_delays $clock $reference $period $inputs $outputs
  aq_partition_budgets $clock $reference $period
}
