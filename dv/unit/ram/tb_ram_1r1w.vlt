`verilator_config
// The macro models are plain Verilog, one file per macro around a shared
// body. The testbench starts its clock from an initial value, draws widths
// from $urandom, and reads only the sizing constants of the GEMM package.
lint_off -rule DECLFILENAME -file "*/dv/gate/*"
lint_off -rule PROCASSINIT -file "*/dv/unit/ram/*"
lint_off -rule WIDTH -file "*/dv/unit/ram/*"
lint_off -rule UNUSEDPARAM -file "*/snr_gemm_pkg.sv"
