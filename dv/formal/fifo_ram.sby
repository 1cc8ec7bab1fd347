[tasks]
d3_prove d3 prove
d4_prove d4 prove
d5_prove d5 prove
d4_cover d4 cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16
timeout 600

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
d3: read_slang -G DEPTH=3 snr_fifo.sv snr_ram_1r1w.sv snr_fifo_ram.sv snr_fifo_ram_prop.sv --top snr_fifo_ram_prop
d4: read_slang -G DEPTH=4 snr_fifo.sv snr_ram_1r1w.sv snr_fifo_ram.sv snr_fifo_ram_prop.sv --top snr_fifo_ram_prop
d5: read_slang -G DEPTH=5 snr_fifo.sv snr_ram_1r1w.sv snr_fifo_ram.sv snr_fifo_ram_prop.sv --top snr_fifo_ram_prop
prep -top snr_fifo_ram_prop
memory_map
opt -fast

[files]
../../rtl/common/snr_fifo.sv
../../rtl/common/snr_ram_1r1w.sv
../../rtl/common/snr_fifo_ram.sv
snr_fifo_ram_prop.sv
