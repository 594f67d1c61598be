rtl/odc_pkg.sv
rtl/odc_servo.sv
+incdir+dv/model
dv/model/odc_model_pkg.sv
dv/unit/servo/tb_servo.sv
