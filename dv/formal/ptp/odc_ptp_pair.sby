[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 10
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS odc_pkg.sv odc_ptp_pair.sv fv_ptp_pair.sv --top fv_ptp_pair
prep -top fv_ptp_pair

[files]
../../../rtl/odc_pkg.sv
../../../rtl/odc_ptp_pair.sv
fv_ptp_pair.sv
