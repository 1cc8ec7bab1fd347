[gold]
read_slang gold/rtl/common/snr_pkg.sv gold/rtl/cp/snr_cp_pkg.sv gold/rtl/cp/snr_cp_job.sv gold/rtl/cp/snr_cp_ctl.sv gold/dv/mutants/eqy/snr_cp_job_port.sv --top snr_cp_job_port
prep -top snr_cp_job_port
flatten
opt_clean

[gate]
read_slang gate/rtl/common/snr_pkg.sv gate/rtl/cp/snr_cp_pkg.sv gate/rtl/cp/snr_cp_job.sv gate/rtl/cp/snr_cp_ctl.sv gate/dv/mutants/eqy/snr_cp_job_port.sv --top snr_cp_job_port
prep -top snr_cp_job_port
flatten
opt_clean

[match *]
# Only the registered outputs are matched. Both jobs and the arbiter then
# stay in one partition, so the proof follows their joint state from reset
# instead of cutting it at the job state and the grants.
nodefault
gold-match observed_q

# The proof needs an invariant that ties the job's sent flag to the
# arbiter's busy state, and pdr finds it without help.
[strategy pdr]
use sby
engine abc pdr
