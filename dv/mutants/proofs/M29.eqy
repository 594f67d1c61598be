# M29 against the unchanged sources, default build
#
# Keep every unit but the SYNC generator and the sequencer as an identical
# black box, so that its inputs are compared and its outputs are shared by the
# two designs. The operand bus is left unmatched, because the mutant changes
# its SYNC code bits on purpose and the sequencer must be shown to drop them.

[gold]
read_slang -DSYNTHESIS --keep-hierarchy orig/rtl/odc_pkg.sv orig/rtl/odc_time_counter.sv orig/rtl/odc_timebase.sv orig/rtl/odc_irq.sv orig/rtl/odc_regs.sv orig/rtl/odc_seq_pkg.sv orig/rtl/odc_seq_table.sv orig/rtl/odc_seq.sv orig/rtl/odc_port_slot.sv orig/rtl/odc_port_speed.sv orig/rtl/odc_port_regs.sv orig/rtl/odc_port_ring.sv orig/rtl/odc_port_latch.sv orig/rtl/odc_dgram_path.sv orig/rtl/odc_dgram_ring.sv orig/rtl/odc_dgram.sv orig/rtl/odc_sync_place.sv orig/rtl/odc_sync_chan.sv orig/rtl/odc_sync.sv orig/rtl/odc_servo.sv orig/rtl/odc_monitor.sv orig/rtl/odc_latch.sv orig/rtl/odc_ptp_pair.sv orig/rtl/odc_ptp.sv orig/rtl/odc_top.sv --top odc_top
blackbox odc_dgram* odc_irq* odc_latch* odc_monitor* odc_port_* odc_regs* odc_servo* odc_time* odc_ptp* odc_sync_place* odc_seq_table*
prep -top odc_top
flatten
opt_clean -purge

[gate]
read_slang -DSYNTHESIS --keep-hierarchy rtl/odc_pkg.sv rtl/odc_time_counter.sv rtl/odc_timebase.sv rtl/odc_irq.sv rtl/odc_regs.sv rtl/odc_seq_pkg.sv rtl/odc_seq_table.sv rtl/odc_seq.sv rtl/odc_port_slot.sv rtl/odc_port_speed.sv rtl/odc_port_regs.sv rtl/odc_port_ring.sv rtl/odc_port_latch.sv rtl/odc_dgram_path.sv rtl/odc_dgram_ring.sv rtl/odc_dgram.sv rtl/odc_sync_place.sv rtl/odc_sync_chan.sv rtl/odc_sync.sv rtl/odc_servo.sv rtl/odc_monitor.sv rtl/odc_latch.sv rtl/odc_ptp_pair.sv rtl/odc_ptp.sv rtl/odc_top.sv --top odc_top
blackbox odc_dgram* odc_irq* odc_latch* odc_monitor* odc_port_* odc_regs* odc_servo* odc_time* odc_ptp* odc_sync_place* odc_seq_table*
prep -top odc_top
flatten
opt_clean -purge

[match *]
gold-nomatch *opnd*
gate-nomatch *opnd*

# Prove most partitions combinationally, and the operand capture, which the
# SAT step does not finish, with the SMT solver
[strategy sat]
use sat
depth 5
timeout 20

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
