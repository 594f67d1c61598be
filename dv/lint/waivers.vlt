`verilator_config
// Lint waivers, each with its reason

// The package holds the whole register map, also for units that are not built yet.
lint_off -rule UNUSEDPARAM -file "*rtl/odc_pkg.sv"

// The field name follows the CTRL.REFERENCE register field. No C++ model is built from the RTL.
lint_off -rule SYMRSVDWORD -file "*rtl/odc_pkg.sv" -match "*reference*"

// The LATCH unit is not built yet, so its inputs and sequencer grants are unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/odc_top.sv" -match "*i_latch*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/odc_top.sv" -match "*seq_gnt*"

// The drift servo is not built yet, so the time difference has no reader.
lint_off -rule UNUSEDSIGNAL -file "*rtl/odc_top.sv" -match "*tdiff*"

// The operand select of the executing micro-op is read in its decoded copy y_pick_r.
lint_off -rule UNUSEDSIGNAL -file "*rtl/odc_seq.sv" -match "*x_op_r*"
