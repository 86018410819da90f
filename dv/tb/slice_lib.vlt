// =============================================================================
// slice_lib.vlt : Waivers of the top-level build on the slice library
// =============================================================================

`verilator_config

// The library wrapper, read first, stands in for the RTL slice, and it is
// built at the slice's default configuration, the one the testbench uses, so
// it takes no parameters
lint_off -rule MODDUP -file "*rtl/slice/crw_slice.sv"
lint_off -rule PINNOTFOUND -file "*rtl/top/crw_hn.sv"
