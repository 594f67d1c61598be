rtl/odc_pkg.sv
rtl/odc_port_latch.sv
dv/unit/port_latch/tb_port_latch.sv
