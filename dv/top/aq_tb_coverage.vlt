// =============================================================================
// aq_tb_coverage.vlt  Line coverage scope of the top-level models
// =============================================================================

`verilator_config

// The coverage report counts design files only
coverage_off -file "*dv/top/*"
coverage_off -file "*rtl/*_chk.sv"
