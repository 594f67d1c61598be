rtl/odc_pkg.sv
rtl/odc_dgram.sv
dv/unit/dgram/tb_dgram.sv
