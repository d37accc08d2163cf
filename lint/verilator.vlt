`verilator_config
// Waivers for `make lint`, each with its reason

// The synchronizer's last stage is the asynchronous clear of every other flop
// (rst_no), and each stage is also the data of the next, so Verilator sees
// sync_q used both ways. The waiver is kept to that signal so that any other
// mixed use of a reset is still reported.
lint_off -rule SYNCASYNCNET -file "*rtl/aqf_rst_sync.sv" -match "*sync_q*"

// The package serves every unit and every geometry, so a build uses only
// some of its constants and some bits of its helper functions' arguments
lint_off -rule UNUSEDPARAM -file "*rtl/aqf_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/aqf_pkg.sv"

// The macro simulation models share one file, named after none of them
lint_off -rule DECLFILENAME -file "*dv/macros/aqf_macro_models.sv"
