# Verilog models of the ASAP7 standard cells, from their Liberty functions.

# Every cell becomes a small module with the logic of its function, and the
# flops and latches their ff and latch groups. The synthesized netlist is
# simulated as it is, so its shared modules stay shared and Verilator inlines
# the cells itself.
yosys -import

foreach lib $::env(SNR_GATE_LIBS) {
  read_liberty -ignore_miss_func $lib
}
opt_clean -purge
write_verilog -noattr $::env(SNR_GATE_OUT)
