`verilator_config

// The package carries every width of every build, and a given build leaves some unused
lint_off -rule UNUSEDPARAM -file "*rtl/common/mrj_pkg.sv"

// rst_ni feeds the asynchronous resets and also the disable of every concurrent
// assertion, which Verilator counts as a synchronous use; the assertions are not logic
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni*"

// The synchronizer's last stage is the internal reset, so it drives asynchronous
// resets and the assertion disables; the same reason as above
lint_off -rule SYNCASYNCNET -file "*rtl/common/mrj_rst_sync.sv"
