[gold]
# Tree registers are read as plain nets and split by driver, so entries
# that feed nothing are removed before gold and gate nets are matched.
read_slang --no-implicit-memories gold/rtl/vec/snr_vec_mul.sv gold/dv/mutants/eqy/snr_vec_mul_params.sv --top snr_vec_mul_params
prep -top snr_vec_mul_params
flatten
splitcells
splitnets -driver
opt_clean

[gate]
read_slang --no-implicit-memories gate/rtl/vec/snr_vec_mul.sv gate/dv/mutants/eqy/snr_vec_mul_params.sv --top snr_vec_mul_params
prep -top snr_vec_mul_params
flatten
splitcells
splitnets -driver
opt_clean

[collect *]
join *

[strategy sat]
use sat
depth 5
