// =============================================================================
// aq_lint.vlt  Verilator lint waivers
// =============================================================================

`verilator_config

// The package holds constants shared by every unit, and a build or a single
// unit linted alone does not use all of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/aq_pkg.sv"
