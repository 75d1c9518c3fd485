# =============================================================================
# pdn_block.tcl  Power grid of a hard block
# =============================================================================

# The platform's grid for a block, with straps and pins on M5
source $::env(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
source $::env(SCRIPTS_DIR)/util.tcl

# RAM macros, whose power pins on M4 meet the M5 straps
set rams [lsort -unique [lmap inst [find_macros] {[$inst getMaster] getName}]]
if {[llength $rams] > 0} {
  define_pdn_grid -macro -cells $rams -halo {2.0 2.0 2.0 2.0} \
    -voltage_domains {CORE} -name ram_grid
  add_pdn_connect -grid {ram_grid} -layers {M4 M5}
}
