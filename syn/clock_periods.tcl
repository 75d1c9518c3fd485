# =============================================================================
# clock_periods.tcl  Clock periods against the build's sign-off periods
# =============================================================================

# Clock clk, and fe_clk where the design has that port, must run at the
# sign-off periods that syn/config.mk exports for the build. The periods are
# read back from the SDC as floats, so they are compared within 0.01 ps.
# Returns a list of clock name, period and expected period, where a missing
# value is empty, and one message for each clock that fails.
proc aq_clock_periods {} {
  set required [list clk AQ_SIGNOFF_CLK_PERIOD]
  if {[llength [get_ports -quiet fe_clk]] > 0} {
    lappend required fe_clk AQ_SIGNOFF_FE_PERIOD
  }

  set periods {}
  set errors {}
  foreach {name variable} $required {
    set expected ""
    if {[info exists ::env($variable)] && [string is double -strict $::env($variable)]} {
      set expected $::env($variable)
    }
    set period ""
    set clock [get_clocks -quiet $name]
    if {[llength $clock] > 0} {
      set period [get_property $clock period]
    }
    lappend periods [list $name $period $expected]

    if {$expected eq ""} {
      lappend errors "no sign-off period for clock $name in $variable"
    } elseif {$period eq ""} {
      lappend errors "no clock $name, sign-off period $expected ps"
    } elseif {abs($period - $expected) > 0.01} {
      lappend errors [format "clock %s period %.3f ps, sign-off period %s ps" \
        $name $period $expected]
    }
  }
  return [list $periods $errors]
}
