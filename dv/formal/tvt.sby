[tasks]
prove
cover small
small_bmc small

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 30
small_bmc: mode bmc
small_bmc: depth 20
timeout 1800

[engines]
smtbmc bitwuzla

[script]
prove: read_slang snr_pkg.sv snr_tvt_scan.sv snr_tvt.sv snr_tvt_prop.sv --top snr_tvt_prop
small: exec -expect-return 0 -- sed -e '/TT_ENTRIES.=/s/64/8/' snr_pkg.sv > snr_pkg_small.sv
small: exec -expect-return 0 -- grep -q 'TT_ENTRIES.=.8;' snr_pkg_small.sv
small: read_slang snr_pkg_small.sv snr_tvt_scan.sv snr_tvt.sv snr_tvt_prop.sv --top snr_tvt_prop
prep -top snr_tvt_prop

[files]
../../rtl/common/snr_pkg.sv
../../rtl/tvt/snr_tvt_scan.sv
../../rtl/tvt/snr_tvt.sv
snr_tvt_prop.sv
