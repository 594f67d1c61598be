# M87: reset value of the captured domain of a LATCH slot
# A slot reads its captured domain only for the step strobe it collects and at the landing of its job. Every
# capture writes the domain and clears the collected steps, and a job lands only after its capture, so the
# reset value never reaches an output. The LATCH unit of rtl/ runs beside the unchanged one of orig/
# (fv_latch_pair.sv) on the same inputs with the default build's parameters. Both must answer the register
# path, request jobs, present operands and raise interrupts alike in every clock after the first reset clock.
# Grants and results are limited as the sequencer schedule proof shows, and the copy of rtl/ is held to the
# source rules which that proof assumes. With free results the mutant is not equivalent, because a result
# that lands without a capture copies the reset domain into LATCH_STATUS.
#
# pair   the two LATCH units, by PDR

[tasks]
pair: default

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS --libmap fv_latch_pair.map --top fv_latch_pair_cfg
prep -top fv_latch_pair

[files]
../../../rtl/odc_pkg.sv
../../../rtl/odc_latch.sv
orig_odc_latch.sv ../../../orig/rtl/odc_latch.sv
fv_latch_pair.sv
fv_latch_pair.map
