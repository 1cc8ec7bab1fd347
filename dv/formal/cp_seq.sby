[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12
timeout 1200

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang snr_pkg.sv snr_cp_pkg.sv snr_cp_dma_slot.sv snr_cp_seq.sv snr_cp_seq_prop.sv --top snr_cp_seq_prop
prep -top snr_cp_seq_prop
async2sync
splitcells
splitnets
opt_clean
opt -fast

[files]
../../rtl/common/snr_pkg.sv
../../rtl/cp/snr_cp_pkg.sv
../../rtl/cp/snr_cp_dma_slot.sv
../../rtl/cp/snr_cp_seq.sv
snr_cp_seq_prop.sv
