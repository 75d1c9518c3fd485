# =============================================================================
# macro_place.tcl  Macro columns of back-to-back pairs
# =============================================================================

namespace eval macro_columns {
  proc round_up {value step} {
    return [expr {(($value + $step - 1) / $step) * $step}]
  }

  proc round_down {value step} {
    return [expr {($value / $step) * $step}]
  }

  proc microns {value dbu} {
    return [format %.3f [expr {double($value) / $dbu}]]
  }

  # Positions snap down onto a grid that starts at origin
  proc snap {origin step value} {
    return [expr {$origin + [round_down [expr {$value - $origin}] $step]}]
  }

  # The flow sources this file at global level, next to its own halo
  # variables, so every name stays inside this namespace and procedure.
  proc place_columns {} {
    set block [ord::get_db_block]
    set tech  [[ord::get_db] getTech]
    set dbu   [$block getDbUnitsPerMicron]
    set grid  [$tech getManufacturingGrid]

    # ---------------------------------------------------------------------------
    # Macros and their pin edge
    # ---------------------------------------------------------------------------
    # Every RAM master must have all signal pins on its left or its right
    # edge. The pin side decides which of R0 and MY faces outwards in a pair.
    # Hard blocks of the partition (the flow's BLOCKS) have pins on every edge
    # and stand apart from the RAMs, at the right edge of the core.
    set block_masters [expr {[info exists ::env(BLOCKS)] ? $::env(BLOCKS) : ""}]
    set macros {}
    set hard_blocks {}
    foreach inst [$block getInsts] {
      if {[[$inst getMaster] getType] ne "BLOCK"} {
        continue
      }
      if {[lsearch -exact $block_masters [[$inst getMaster] getName]] >= 0} {
        lappend hard_blocks [list [$inst getName] $inst]
      } else {
        lappend macros [list [$inst getName] $inst]
      }
    }
    set macros [lsort -dictionary -index 0 $macros]
    set hard_blocks [lsort -dictionary -index 0 $hard_blocks]
    if {[llength $macros] + [llength $hard_blocks] == 0} {
      utl::error FLW 701 "macro_place: no macros found"
    }

    set macro_width  0
    set macro_height 0
    set pin_side     "left"
    set edge_pins    0
    foreach master_name [lsort -unique [lmap entry $macros {[[lindex $entry 1] getMaster] getName}]] {
      set master [[ord::get_db] findMaster $master_name]
      set width  [$master getWidth]
      set height [$master getHeight]
      set macro_width  [expr {max($macro_width, $width)}]
      set macro_height [expr {max($macro_height, $height)}]

      set left  0
      set right 0
      foreach mterm [$master getMTerms] {
        if {[$mterm getSigType] ne "SIGNAL"} {
          continue
        }
        set box [$mterm getBBox]
        if {[$box xMin] == 0} {
          incr left
        } elseif {[$box xMax] == $width} {
          incr right
        } else {
          utl::error FLW 702 "macro_place: pin [$mterm getName] of $master_name is on neither vertical edge"
        }
      }
      if {$left > 0 && $right > 0} {
        utl::error FLW 703 "macro_place: $master_name has pins on both vertical edges"
      }
      set side [expr {$left > 0 ? "left" : "right"}]
      if {$edge_pins > 0 && $pin_side ne $side} {
        utl::error FLW 704 "macro_place: macro masters disagree on their pin edge"
      }
      set pin_side  $side
      set edge_pins [expr {max($edge_pins, $left + $right)}]
    }

    # Outer macro of a pair on the left, inner one on the right
    if {$pin_side eq "left"} {
      set orients {R0 MY}
    } else {
      set orients {MY R0}
    }

    # ---------------------------------------------------------------------------
    # Grids
    # ---------------------------------------------------------------------------
    set site_width 0
    set row_height 0
    foreach row [$block getRows] {
      set site [$row getSite]
      if {[$site getClass] ne "CORE"} {
        continue
      }
      if {$row_height == 0 || [$site getHeight] < $row_height} {
        lassign [$row getOrigin] row_x row_y
        set site_width [$site getWidth]
        set row_height [$site getHeight]
      }
    }
    if {$row_height == 0} {
      utl::error FLW 705 "macro_place: no core rows"
    }

    lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
    set halo_x [round_up [expr {round($halo_x * $dbu)}] $site_width]
    set halo_y [round_up [expr {round($halo_y * $dbu)}] $row_height]

    set core [$block getCoreArea]
    set core_x0 [$core xMin]
    set core_y0 [$core yMin]
    set core_x1 [$core xMax]
    set core_y1 [$core yMax]

    # ---------------------------------------------------------------------------
    # Channel width needed by the pins
    # ---------------------------------------------------------------------------
    # A channel faces the pin edges of two macros per tier. Each of their pins is
    # given one track on every vertical routing layer taken together, and the
    # halos of both sides come on top.
    set min_layer [[$tech findLayer $::env(MIN_ROUTING_LAYER)] getRoutingLevel]
    set max_layer [[$tech findLayer $::env(MAX_ROUTING_LAYER)] getRoutingLevel]
    set tracks_per_um 0.0
    foreach layer [$tech getLayers] {
      set level [$layer getRoutingLevel]
      if {$level < $min_layer || $level > $max_layer || [$layer getDirection] ne "VERTICAL"} {
        continue
      }
      set tracks_per_um [expr {$tracks_per_um + double($dbu) / [$layer getPitchX]}]
    }
    if {$tracks_per_um == 0.0} {
      utl::error FLW 706 "macro_place: no vertical routing layer"
    }
    set min_channel [round_up [expr {2 * $halo_x + round(2.0 * $edge_pins / $tracks_per_um * $dbu)}] $site_width]

    # ---------------------------------------------------------------------------
    # Hard blocks
    # ---------------------------------------------------------------------------
    # Each block gets, on every side, the halo plus one routing track of the
    # layers that run along that side for each pin on it, and the same again
    # for its neighbour. The blocks stand in columns from the right edge of the
    # core, each column filled upwards, and the RAM columns take the width to
    # the left of them.
    set placed {}
    set ram_x1 $core_x1
    if {[llength $hard_blocks] > 0} {
      set h_tracks_per_um 0.0
      foreach layer [$tech getLayers] {
        set level [$layer getRoutingLevel]
        if {$level < $min_layer || $level > $max_layer || [$layer getDirection] ne "HORIZONTAL"} {
          continue
        }
        set h_tracks_per_um [expr {$h_tracks_per_um + double($dbu) / [$layer getPitchY]}]
      }
      if {$h_tracks_per_um == 0.0} {
        utl::error FLW 714 "macro_place: no horizontal routing layer"
      }
      # Pins per side of every block master
      set block_gap_x [expr {2 * $halo_x}]
      set block_gap_y [expr {2 * $halo_y}]
      foreach master_name [lsort -unique [lmap entry $hard_blocks {[[lindex $entry 1] getMaster] getName}]] {
        set master [[ord::get_db] findMaster $master_name]
        set width  [$master getWidth]
        set height [$master getHeight]
        set counts [dict create left 0 right 0 bottom 0 top 0]
        foreach mterm [$master getMTerms] {
          if {[$mterm getSigType] ne "SIGNAL"} {
            continue
          }
          set box [$mterm getBBox]
          set distances [list left [$box xMin] right [expr {$width - [$box xMax]}] \
                              bottom [$box yMin] top [expr {$height - [$box yMax]}]]
          set nearest [lindex [lsort -integer -stride 2 -index 1 $distances] 0]
          dict incr counts $nearest
        }
        set side_x [expr {max([dict get $counts left], [dict get $counts right])}]
        set side_y [expr {max([dict get $counts bottom], [dict get $counts top])}]
        set block_gap_x [expr {max($block_gap_x, 2 * $halo_x + round(2.0 * $side_x / $tracks_per_um * $dbu))}]
        set block_gap_y [expr {max($block_gap_y, 2 * $halo_y + round(2.0 * $side_y / $h_tracks_per_um * $dbu))}]
      }
      set block_gap_x [round_up $block_gap_x $site_width]
      set block_gap_y [round_up $block_gap_y $row_height]

      set column_x1 $core_x1
      set column_width 0
      set y [expr {$core_y0 + $block_gap_y}]
      set columns 1
      foreach entry $hard_blocks {
        lassign $entry name inst
        set master [$inst getMaster]
        set width  [$master getWidth]
        set height [$master getHeight]
        if {$y + $height + $block_gap_y > $core_y1} {
          set column_x1 [expr {$column_x1 - $column_width - $block_gap_x}]
          set column_width 0
          set y [expr {$core_y0 + $block_gap_y}]
          incr columns
        }
        if {$y + $height + $block_gap_y > $core_y1} {
          utl::error FLW 715 "macro_place: block $name of [microns $height $dbu] um does not fit the core height"
        }
        set column_width [expr {max($column_width, $width)}]
        lappend placed [list $name $inst $column_x1 $y]
        set y [snap $row_y $row_height [expr {$y + $height + $block_gap_y + $row_height - 1}]]
      }
      set ram_x1 [round_down [expr {$column_x1 - $column_width - $block_gap_x - $block_gap_x / 2}] $site_width]
      if {$ram_x1 - $core_x0 < $block_gap_x} {
        utl::error FLW 716 "macro_place: [llength $hard_blocks] blocks in $columns columns do not fit the core width"
      }
      foreach entry $placed {
        lassign $entry name inst column_right y
        set x [snap $row_x $site_width [expr {$column_right - $block_gap_x - [[$inst getMaster] getWidth]}]]
        set y [snap $row_y $row_height $y]
        place_macro -macro_name $name -location [list [microns $x $dbu] [microns $y $dbu]] -orientation R0
      }
      puts "macro_place: [llength $hard_blocks] blocks in $columns columns, gaps of\
        [microns $block_gap_x $dbu] um across and [microns $block_gap_y $dbu] um along"
    }

    # ---------------------------------------------------------------------------
    # Tiers and pairs
    # ---------------------------------------------------------------------------
    # As many tiers as the core height holds, so the pairs, and with them the
    # pin channels between them, are as few and as wide as possible. The spare
    # width and height are shared evenly among the gaps, the edges included.
    set core_width  [expr {$ram_x1 - $core_x0}]
    set core_height [expr {$core_y1 - $core_y0}]
    if {[llength $macros] > 0} {
      set tiers [expr {($core_height - $halo_y) / ($macro_height + $halo_y)}]
      if {$tiers < 1} {
        utl::error FLW 707 "macro_place: a macro of [microns $macro_height $dbu] um does not fit the core height"
      }
      set pairs        [expr {([llength $macros] + 2 * $tiers - 1) / (2 * $tiers)}]
      set tiers        [expr {min($tiers, ([llength $macros] + 2 * $pairs - 1) / (2 * $pairs))}]
      set inner_offset [round_up [expr {$macro_width + $halo_x}] $site_width]
      set pair_width   [expr {$inner_offset + $macro_width}]

      set channel [round_down [expr {($core_width - $pairs * $pair_width) / ($pairs + 1)}] $site_width]
      if {$channel < $min_channel} {
        utl::error FLW 708 "macro_place: [llength $macros] macros leave channels of [microns $channel $dbu] um, [microns $min_channel $dbu] um needed"
      }
      set gap [round_down [expr {($core_height - $tiers * $macro_height) / ($tiers + 1)}] $row_height]

      puts "macro_place: [llength $macros] macros in $pairs pairs of $tiers tiers,\
        channels of [microns $channel $dbu] um (at least [microns $min_channel $dbu] um), tier gaps of [microns $gap $dbu] um"

      # ---------------------------------------------------------------------------
      # Placement
      # ---------------------------------------------------------------------------
      # Consecutive names fill a pair upwards, so the macros of one array sit
      # together.
      set index 0
      foreach entry $macros {
        lassign $entry name inst
        set pair [expr {$index / (2 * $tiers)}]
        set tier [expr {($index % (2 * $tiers)) / 2}]
        set side [expr {$index % 2}]
        set x [expr {[snap $row_x $site_width [expr {$core_x0 + $channel + $pair * ($pair_width + $channel)}]] + $side * $inner_offset}]
        set y [snap $row_y $row_height [expr {$core_y0 + $gap + $tier * ($macro_height + $gap)}]]
        place_macro -macro_name $name -location [list [microns $x $dbu] [microns $y $dbu]] -orientation [lindex $orients $side]
        incr index
      }
    }

    # ---------------------------------------------------------------------------
    # Legality
    # ---------------------------------------------------------------------------
    # place_macro moves each macro onto the pin tracks, so the result is checked
    # again: on the manufacturing grid, inside the core by the halo, and apart by
    # the halo. A block's pins on M5 put it on the M5 tracks, whose pitch is not
    # a multiple of the site width, so only the RAMs must sit on the site grid.
    set boxes {}
    foreach entry [concat $macros $hard_blocks] {
      lassign $entry name inst
      set box [$inst getBBox]
      set x0 [$box xMin]
      set y0 [$box yMin]
      set x1 [$box xMax]
      set y1 [$box yMax]
      if {$x0 % $grid != 0 || $y0 % $grid != 0} {
        utl::error FLW 709 "macro_place: $name is off the manufacturing grid"
      }
      if {[lsearch -exact -index 0 $hard_blocks $name] < 0 && ($x0 - $row_x) % $site_width != 0} {
        utl::error FLW 710 "macro_place: $name is off the site grid"
      }
      if {$x0 - $halo_x < $core_x0 || $y0 - $halo_y < $core_y0 ||
          $x1 + $halo_x > $core_x1 || $y1 + $halo_y > $core_y1} {
        utl::error FLW 711 "macro_place: $name or its halo is outside the core"
      }
      if {[$inst getPlacementStatus] ni {LOCKED FIRM COVER}} {
        utl::error FLW 712 "macro_place: $name is not fixed"
      }
      foreach other $boxes {
        lassign $other other_name ox0 oy0 ox1 oy1
        if {$x0 - $halo_x < $ox1 && $ox0 < $x1 + $halo_x &&
            $y0 - $halo_y < $oy1 && $oy0 < $y1 + $halo_y} {
          utl::error FLW 713 "macro_place: $name is within the halo of $other_name"
        }
      }
      lappend boxes [list $name $x0 $y0 $x1 $y1]
    }
    puts "macro_place: [llength $boxes] macros and blocks placed and fixed"
  }
}

macro_columns::place_columns
