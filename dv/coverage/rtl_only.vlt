// =============================================================================
// rtl_only.vlt : Line coverage of the RTL only
// =============================================================================

`verilator_config

// Testbench and models
coverage_off -file "*dv/*"
