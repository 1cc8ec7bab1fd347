[tasks]
prove
cover
bmc

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 40
bmc: mode bmc
bmc: depth 24
timeout 1200

[engines]
smtbmc yices

[script]
read_slang snr_pkg.sv snr_cp_pkg.sv snr_fifo.sv snr_cp_ctl.sv snr_cp_ctx.sv snr_cp_fetch.sv snr_cp_job.sv snr_cp_regs.sv snr_cp_ring.sv snr_cp_dma_slot.sv snr_cp_seq.sv snr_cp_stats.sv snr_cp.sv snr_cp_prop.sv --top snr_cp_prop
prep -top snr_cp_prop
async2sync
memory_map
opt -fast
splitcells
splitnets
opt_clean
opt -fast

[files]
../../rtl/common/snr_pkg.sv
../../rtl/cp/snr_cp_pkg.sv
../../rtl/common/snr_fifo.sv
../../rtl/cp/snr_cp_ctl.sv
../../rtl/cp/snr_cp_ctx.sv
../../rtl/cp/snr_cp_fetch.sv
../../rtl/cp/snr_cp_job.sv
../../rtl/cp/snr_cp_regs.sv
../../rtl/cp/snr_cp_ring.sv
../../rtl/cp/snr_cp_dma_slot.sv
../../rtl/cp/snr_cp_seq.sv
../../rtl/cp/snr_cp_stats.sv
../../rtl/cp/snr_cp.sv
snr_cp_prop.sv
