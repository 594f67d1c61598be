rtl/odc_pkg.sv
rtl/odc_servo.sv
rtl/odc_monitor.sv
dv/unit/servo/tb_monitor.sv
