# =============================================================================
# synth_blocks.tcl  Hard block instances in a parent's synthesis
# =============================================================================
# Sourced by the flow's canonicalize step (SYNTH_CANONICALIZE_TCL), after
# slang has left every instance of a block of BLOCKS unelaborated. slang keeps
# the instance's parameters, and a Liberty cell has none, so the parameters
# are checked against those the block was built with and then removed, and
# the block's Liberty cell takes the place of the module.

set top $::env(DESIGN_NAME)
set probe_dir $::env(OBJECTS_DIR)/blocks
file mkdir $probe_dir

# Parameters of every cell in a selection, as a list of cell names, each
# followed by a dict of parameter name to value. A partial dump names no
# module, so the cell names stand alone.
proc cell_parameters {selection} {
  set cells {}
  set cell ""
  foreach line [split [tee -q -s result.string dump $selection] "\n"] {
    if {[regexp {^\s*cell\s+\S+\s+\\?(\S+)} $line -> name]} {
      set cell $name
      set parameters [dict create]
    } elseif {$cell ne "" && [regexp {^\s*parameter\s+(?:signed\s+|real\s+)?\\?(\S+)\s+(.*)$} $line -> name value]} {
      dict set parameters $name [string trim $value]
    } elseif {$cell ne "" && [regexp {^\s*end\s*$} $line]} {
      lappend cells $cell [lsort -stride 2 -index 0 $parameters]
      set cell ""
    }
  }
  return $cells
}

foreach {block assignments} $::env(AQ_BLOCK_PARAMS) lib $::env(AQ_BLOCK_LIBS) {
  # ---------------------------------------------------------------------------
  # Instances
  # ---------------------------------------------------------------------------
  set instances [cell_parameters t:$block]
  set paths [split [string trim [tee -q -s result.string select -list t:$block]] "\n"]
  if {[llength $instances] == 0} {
    error "synth_blocks: $top has no instance of block $block"
  }
  if {[llength $paths] * 2 != [llength $instances]} {
    error "synth_blocks: [llength $paths] instances of $block selected, [expr {[llength $instances] / 2}] dumped"
  }

  # ---------------------------------------------------------------------------
  # Parameters the block was built with
  # ---------------------------------------------------------------------------
  # One instance of the block, with the parameters of its own run, is
  # elaborated the same way on a copy of the design, where the Liberty cells
  # that the sources instantiate are known
  set overrides {}
  foreach assignment $assignments {
    lassign [split $assignment =] name value
    lappend overrides ".$name\($value\)"
  }
  set probe_file $probe_dir/$block.sv
  set stream [open $probe_file w]
  if {[llength $overrides] > 0} {
    puts $stream "module aq_block_probe;\n  $block #([join $overrides ", "]) u_block ();\nendmodule"
  } else {
    puts $stream "module aq_block_probe;\n  $block u_block ();\nendmodule"
  }
  close $stream

  design -save before_probe
  if {[catch {
    yosys tee -q -o $probe_dir/$block.log read_slang -D SYNTHESIS --compat=vcs \
      --ignore-assertions --top aq_block_probe {*}[env_var_or_empty VERILOG_DEFINES] \
      {*}$::env(VERILOG_FILES) $probe_file --blackboxed-module $block
  }]} {
    error "synth_blocks: elaboration of $probe_file failed, see $probe_dir/$block.log"
  }
  lassign [cell_parameters aq_block_probe/t:$block] probe_cell built
  design -load before_probe

  # ---------------------------------------------------------------------------
  # Check, remove the parameters and read the block's Liberty cell
  # ---------------------------------------------------------------------------
  if {$probe_cell ne "u_block"} {
    error "synth_blocks: no probe instance of $block"
  }
  foreach {instance parameters} $instances {
    if {$parameters ne $built} {
      error "synth_blocks: $instance has parameters {$parameters}, block $block was built with {$built}"
    }
  }
  foreach path $paths {
    puts "synth_blocks: $path is block $block"
  }
  puts "synth_blocks: block $block, [llength $paths] instances, parameters {$built}"

  select -set block_cells t:$block
  foreach name [dict keys $built] {
    setparam -unset $name @block_cells
  }
  select -clear

  if {![file exists $lib]} {
    error "synth_blocks: no Liberty file $lib for block $block"
  }
  read_liberty -setattr liberty_cell -lib $lib
}

# A block pin that the instance lacks, or the other way round, stops here
set log [tee -q -s result.string hierarchy -check -top $top]
if {[regexp -line {^.*Resizing cell port.*$} $log line]} {
  error "synth_blocks: block port width differs from the instance: $line"
}
