// =============================================================================
// aq_lint.vlt  Verilator lint waivers
// =============================================================================

`verilator_config

// The package holds constants shared by every unit, and a build or a single
// unit linted alone does not use all of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/aq_pkg.sv"

// The transform pass package sits in the shared file list, and a unit other
// than the transform, linted alone through its shell, does not use it.
lint_off -rule UNUSEDPARAM -file "*rtl/transform/aq_xf_pass_pkg.sv"
