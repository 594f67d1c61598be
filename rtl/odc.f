rtl/odc_pkg.sv
rtl/odc_time_counter.sv
rtl/odc_timebase.sv
rtl/odc_irq.sv
rtl/odc_regs.sv
rtl/odc_seq_pkg.sv
rtl/odc_seq_table.sv
rtl/odc_seq.sv
rtl/odc_port_slot.sv
rtl/odc_port_speed.sv
rtl/odc_port_regs.sv
rtl/odc_port_ring.sv
rtl/odc_port_latch.sv
rtl/odc_dgram_path.sv
rtl/odc_dgram_ring.sv
rtl/odc_dgram.sv
rtl/odc_sync_place.sv
rtl/odc_sync_chan.sv
rtl/odc_sync.sv
rtl/odc_servo.sv
rtl/odc_monitor.sv
rtl/odc_latch.sv
rtl/odc_ptp_pair.sv
rtl/odc_ptp.sv
rtl/odc_top.sv
