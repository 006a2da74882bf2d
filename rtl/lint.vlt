`verilator_config
// The package lists build limits and record widths that software headers and
// testbenches use; not every one is read by the RTL
lint_off -rule UNUSEDPARAM -file "*/gg_pkg.sv"
// The synchronizer's last stage is the asynchronous reset of the core by design
lint_off -rule SYNCASYNCNET -file "*/gg_rst_sync.sv"
