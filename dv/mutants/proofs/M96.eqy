# M96: snapshot data of the PTP set in the host interface of a build without PTP_EN
# Without PTP_EN no group belongs to the PTP set, so a high-word read always
# takes the main snapshot, and the constant of the removed set is never read.
# The host interface of the no_ptp build against the unchanged sources, with the
# snapshot data bus itself left unmatched because the mutant changes it on purpose.

[gold]
read_slang -DSYNTHESIS -G PTP_EN=0 orig/rtl/odc_pkg.sv orig/rtl/odc_irq.sv orig/rtl/odc_regs.sv --top odc_regs
prep -top odc_regs

[gate]
read_slang -DSYNTHESIS -G PTP_EN=0 rtl/odc_pkg.sv rtl/odc_irq.sv rtl/odc_regs.sv --top odc_regs
prep -top odc_regs

[match odc_regs]
gold-nomatch snap_data
gate-nomatch snap_data

[strategy sat]
use sat
depth 5
