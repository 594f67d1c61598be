[tasks]
prove
spaced
bmc
cut
spaced_cut

[options]
prove: mode prove
spaced: mode prove
bmc: mode bmc
bmc: depth 60
cut: mode bmc
cut: depth 48
cut: expect fail
spaced_cut: mode bmc
spaced_cut: depth 48
spaced_cut: expect fail

[engines]
prove: abc pdr
spaced: abc pdr
bmc: smtbmc yices
cut: smtbmc yices
spaced_cut: smtbmc yices

[script]
prove: read_slang -DSYNTHESIS odc_pkg.sv odc_seq_pkg.sv odc_seq_table.sv odc_seq.sv odc_seq_formal.sv --top odc_seq_formal
spaced: read_slang -DSYNTHESIS -DSEQ_SPACED odc_pkg.sv odc_seq_pkg.sv odc_seq_table.sv odc_seq.sv odc_seq_formal.sv --top odc_seq_formal
cut: read_slang -DSYNTHESIS -DSEQ_CUT=1 odc_pkg.sv odc_seq_pkg.sv odc_seq_table.sv odc_seq.sv odc_seq_formal.sv --top odc_seq_formal
spaced_cut: read_slang -DSYNTHESIS -DSEQ_SPACED -DSEQ_CUT=1 odc_pkg.sv odc_seq_pkg.sv odc_seq_table.sv odc_seq.sv odc_seq_formal.sv --top odc_seq_formal
bmc: read_slang -DSYNTHESIS odc_pkg.sv odc_seq_pkg.sv odc_seq_table.sv odc_seq.sv odc_seq_formal.sv --top odc_seq_formal
prep -top odc_seq_formal

[files]
../../../rtl/odc_pkg.sv
../../../rtl/odc_seq_pkg.sv
../../../rtl/odc_seq_table.sv
../../../rtl/odc_seq.sv
odc_seq_formal.sv
