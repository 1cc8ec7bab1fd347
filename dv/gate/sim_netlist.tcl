# Simulation netlist of a synthesized design for Verilator.

# Every ASAP7 cell becomes the logic of its Liberty function, flattened into
# the design module that uses it. The design's own hierarchy stays, so a
# shared module such as snr_pe is written once. The RAM macro stays a
# black box for the project's behavioural model.
yosys -import

foreach lib $::env(SNR_GATE_LIBS) {
  read_liberty -ignore_miss_func $lib
}
foreach lib $::env(SNR_GATE_MACRO_LIBS) {
  read_liberty -lib $lib
}
read_verilog $::env(SNR_GATE_NETLIST)
hierarchy -check -top $::env(SNR_GATE_TOP)

setattr -mod -set keep_hierarchy 1 snr_*
flatten
opt_clean -purge
tee -o $::env(SNR_GATE_OUT).stat stat
write_verilog -noattr $::env(SNR_GATE_OUT)
