# LATCH unit and interrupts: model and RTL disagreements

Cases where the LATCH model (`dv/model/odc_latch_model.svh`) and the RTL disagreed, each decided by the
Otley-DC interface specification, section LATCH unit. A case gives the stimulus, the expected and seen
values, the test and its seed.

## Cases

None. The LATCH tests (`latch_*`) and the interrupt test (`irq_all`) agreed with the model on their first run
against the wired unit, on every build in `dv/tests.list` and with `NUM_LATCH` = 1. To show that the
comparisons can fail, the model was changed on a copy in a scratch build folder: a half step of 16 units instead
of 15, a result one clock later than the sequencer gives, and STEPPED never set. Each change failed
`latch_single` or `latch_meet`.

## Open points

None. Every meeting case that the tests drive has an exactly determined outcome in the section.
