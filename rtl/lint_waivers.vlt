`verilator_config

// The macro stubs only declare ports, so synthesis and lint see the macro interface
lint_off -rule UNUSEDSIGNAL -file "*syn/asap7/fakeram7_bb.sv"
lint_off -rule UNDRIVEN -file "*syn/asap7/fakeram7_bb.sv"
// Nine macro stubs share one file because none of them carries logic
lint_off -rule DECLFILENAME -file "*syn/asap7/fakeram7_bb.sv"

// The reset in the disable iff of an assertion is counted as a synchronous use
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni*"

// The package names every width and bound of the configuration, also those that no unit reads
lint_off -rule UNUSEDPARAM -file "*rtl/tmk_pkg.sv"
