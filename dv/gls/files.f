+define+ODC_GATE_LEVEL
rtl/odc_pkg.sv
+incdir+dv/model
+incdir+dv/tb
dv/model/odc_model_pkg.sv
dv/tb/odc_tb_if.sv
dv/tb/odc_tb_pkg.sv
dv/gls/tb_gls.sv
