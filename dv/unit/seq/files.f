rtl/odc_pkg.sv
rtl/odc_seq_pkg.sv
rtl/odc_seq_table.sv
rtl/odc_seq.sv
dv/unit/seq/tb_seq.sv
