`verilator_config
// The package lists build limits and record widths that software headers and
// testbenches use; not every one is read by the RTL
lint_off -rule UNUSEDPARAM -file "*/gg_pkg.sv"
// The synchronizer's last stage is the asynchronous reset of the core by design
lint_off -rule SYNCASYNCNET -file "*/gg_rst_sync.sv"
// The build without FRER generates none of the recovery state, so the
// records and constants of its package go unused there
lint_off -rule UNUSEDPARAM -file "*/gg_frer_pkg.sv"
