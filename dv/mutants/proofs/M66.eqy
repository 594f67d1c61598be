# M66: LATCH operand fields outside a and code set to ones instead of zeros
# The LATCH unit's operands reach only the sequencer, which reads a and code of a LATCH job and masks the
# rest, so the LATCH unit and the sequencer, joined as the top level joins them, must behave the same with
# every other source left free. The default build's parameters (both LATCH inputs, fine codes) are used.

[gold]
read_slang -DSYNTHESIS --top odc_latch_seq orig/rtl/odc_pkg.sv orig/rtl/odc_seq_pkg.sv orig/rtl/odc_seq_table.sv orig/rtl/odc_seq.sv orig/rtl/odc_latch.sv dv/mutants/proofs/odc_latch_seq.sv
prep -top odc_latch_seq
flatten

[gate]
read_slang -DSYNTHESIS --top odc_latch_seq rtl/odc_pkg.sv rtl/odc_seq_pkg.sv rtl/odc_seq_table.sv rtl/odc_seq.sv rtl/odc_latch.sv dv/mutants/proofs/odc_latch_seq.sv
prep -top odc_latch_seq
flatten

[partition *]
merge *

[strategy sat]
use sat
depth 1
