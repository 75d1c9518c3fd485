# =============================================================================
# pdn_parent.tcl  Power grid of a partition with hard blocks
# =============================================================================
# The grid is that of the platform for a parent of blocks
# (BLOCKS_grid_strategy.tcl), except that its macro grid is kept to the
# blocks. RAM macros have their power pins on M4 and get the macro grid of the
# platform's default strategy instead.

source $::env(SCRIPTS_DIR)/util.tcl

# -----------------------------------------------------------------------------
# Nets and domain
# -----------------------------------------------------------------------------
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# -----------------------------------------------------------------------------
# Standard cell grid
# -----------------------------------------------------------------------------
define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M6}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_ring -grid {top} -layers {M5 M6} -widths {0.504 0.544} -spacings {0.096} \
  -core_offset {0.504}
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {2.16} \
  -offset {1.50} -extend_to_core_ring
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {4.32} \
  -offset {1.504} -extend_to_core_ring
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}

# -----------------------------------------------------------------------------
# Macro grids
# -----------------------------------------------------------------------------
set blocks {}
set rams {}
foreach inst [find_macros] {
  set master [[$inst getMaster] getName]
  if {[lsearch -exact $::env(BLOCKS) $master] >= 0} {
    lappend blocks $master
  } else {
    lappend rams $master
  }
}
set blocks [lsort -unique $blocks]
set rams [lsort -unique $rams]

# Blocks, whose M5 grid meets the M6 straps
if {[llength $blocks] > 0} {
  set halo_x $::env(MACRO_ROWS_HALO_X)
  set halo_y $::env(MACRO_ROWS_HALO_Y)
  define_pdn_grid -macro -cells $blocks -halo "$halo_x $halo_y $halo_x $halo_y" \
    -voltage_domains {CORE} -name block_grid
  add_pdn_connect -grid {block_grid} -layers {M5 M6}
}

# RAM macros, whose power pins on M4 meet the M5 straps
if {[llength $rams] > 0} {
  define_pdn_grid -macro -cells $rams -halo {2.0 2.0 2.0 2.0} \
    -voltage_domains {CORE} -name ram_grid
  add_pdn_connect -grid {ram_grid} -layers {M4 M5}
}
