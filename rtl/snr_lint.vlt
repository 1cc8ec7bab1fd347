`verilator_config
// The package defines formats for software and testbenches too, so some of
// its constants have no user in the RTL.
lint_off -rule UNUSEDPARAM -file "*/snr_pkg.sv"
// The first synchronizer flop feeds the second, whose output resets the
// block, and the tool takes the two bits of one vector as one net.
lint_off -rule SYNCASYNCNET -file "*/snr_reset_sync.sv"
// The reset synchronizer's checker samples the raw reset in its assertions.
lint_off -rule SYNCASYNCNET -file "*/snr_npu_top.sv" -match "*rst_n*"
// The RAM wrapper's BANK parameter only selects macros in the ASAP7 build.
lint_off -rule UNUSEDPARAM -file "*/snr_ram_1r1w.sv" -match "*BANK*"
