`verilator_config

// The package holds the constants of every unit and of both builds, and one
// build reads only part of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/slh_pkg.sv"

// The assertion macros name the reset in disable iff, which Verilator counts
// as a synchronous read of an asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*" -match "*both synchronous and async: '*rst_n*'"

// The synchronizer's last stage drives the asynchronous resets behind it, and
// the assertions there read it in disable iff, as above.
lint_off -rule SYNCASYNCNET -file "*rtl/common/slh_rst_sync.sv"
