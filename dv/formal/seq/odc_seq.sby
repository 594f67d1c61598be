[tasks]
prove
spaced
bmc

[options]
prove: mode prove
prove: depth 48
spaced: mode prove
spaced: depth 48
bmc: mode bmc
bmc: depth 60

[engines]
smtbmc yices

[script]
prove: read_slang -DSYNTHESIS odc_pkg.sv odc_seq_pkg.sv odc_seq_table.sv odc_seq.sv odc_seq_formal.sv --top odc_seq_formal
spaced: read_slang -DSYNTHESIS -DSEQ_SPACED odc_pkg.sv odc_seq_pkg.sv odc_seq_table.sv odc_seq.sv odc_seq_formal.sv --top odc_seq_formal
bmc: read_slang -DSYNTHESIS odc_pkg.sv odc_seq_pkg.sv odc_seq_table.sv odc_seq.sv odc_seq_formal.sv --top odc_seq_formal
prep -top odc_seq_formal

[files]
../../../rtl/odc_pkg.sv
../../../rtl/odc_seq_pkg.sv
../../../rtl/odc_seq_table.sv
../../../rtl/odc_seq.sv
odc_seq_formal.sv
