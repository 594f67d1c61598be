[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS odc_pkg.sv odc_time_counter.sv odc_timebase.sv fv_timebase.sv --top fv_timebase
prep -top fv_timebase

[files]
../../../rtl/odc_pkg.sv
../../../rtl/odc_time_counter.sv
../../../rtl/odc_timebase.sv
fv_timebase.sv
