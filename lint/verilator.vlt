`verilator_config
// Waivers for `make lint`, each with its reason

// The assertion macros disable on reset with `disable iff`, which Verilator
// counts as a synchronous use of the asynchronous reset
lint_off -rule SYNCASYNCNET

// The package serves every unit and every geometry, so a build uses only
// some of its constants and some bits of its helper functions' arguments
lint_off -rule UNUSEDPARAM -file "*rtl/aqf_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/aqf_pkg.sv"

// The macro simulation models share one file, named after none of them
lint_off -rule DECLFILENAME -file "*dv/macros/aqf_macro_models.sv"
