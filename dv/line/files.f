-f rtl/odc.f
+incdir+dv/line
dv/tb/odc_tb_if.sv
dv/tb/odc_tb_pkg.sv
dv/line/odc_line_checks.sv
dv/line/tb_line.sv
