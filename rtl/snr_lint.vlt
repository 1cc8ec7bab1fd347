`verilator_config
// The package defines formats for software and testbenches too, so some of
// its constants have no user in the RTL.
lint_off -rule UNUSEDPARAM -file "*/snr_pkg.sv"
