`verilator_config

// Only the RTL is counted, so the testbenches and monitors carry no points
coverage_off -file "dv/*"
