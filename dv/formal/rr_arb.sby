[tasks]
n3_prove n3 prove
n10_prove n10 prove
n3_cover n3 cover
n10_cover n10 cover

[options]
prove: mode prove
cover: mode cover
cover: depth 14
timeout 600

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
n3: read_slang -G N=3 snr_rr_arb.sv snr_rr_arb_prop.sv --top snr_rr_arb_prop
n10: read_slang -G N=10 snr_rr_arb.sv snr_rr_arb_prop.sv --top snr_rr_arb_prop
prep -top snr_rr_arb_prop

[files]
../../rtl/common/snr_rr_arb.sv
snr_rr_arb_prop.sv
