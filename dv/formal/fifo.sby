[tasks]
d2_prove d2 prove
d3_prove d3 prove
d4_prove d4 prove
d3_cover d3 cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12
timeout 600

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
d2: read_slang -G DEPTH=2 snr_fifo.sv snr_fifo_prop.sv --top snr_fifo_prop
d3: read_slang -G DEPTH=3 snr_fifo.sv snr_fifo_prop.sv --top snr_fifo_prop
d4: read_slang -G DEPTH=4 snr_fifo.sv snr_fifo_prop.sv --top snr_fifo_prop
prep -top snr_fifo_prop
memory_map
opt -fast

[files]
../../rtl/common/snr_fifo.sv
snr_fifo_prop.sv
