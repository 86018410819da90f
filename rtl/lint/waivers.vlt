// =============================================================================
// waivers.vlt : Verilator lint waivers for the shipped builds
// =============================================================================

`verilator_config

// The macro declarations are empty blackboxes read only to elaborate the
// synthesis build, so their ports are neither driven nor used.
lint_off -rule UNDRIVEN -file "*syn/asap7_macros_bb.v"
lint_off -rule UNUSEDSIGNAL -file "*syn/asap7_macros_bb.v"

// One file declares every macro, named as the ASAP7 library names them.
lint_off -rule DECLFILENAME -file "*syn/asap7_macros_bb.v"

// The package holds the configurations of every build; each build uses one.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/crw_pkg.sv"

// The address helpers each read one field of a full address.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/crw_pkg.sv"

// The reset also disables every concurrent assertion, and the linter counts
// that as a synchronous use of the asynchronous reset net.
lint_off -rule SYNCASYNCNET
