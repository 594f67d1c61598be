rtl/odc_pkg.sv
rtl/odc_time_counter.sv
rtl/odc_timebase.sv
dv/unit/timebase/tb_timebase.sv
