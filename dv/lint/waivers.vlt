`verilator_config
// Lint waivers, each with its reason

// The package holds the whole register map, also for units that are not built yet.
lint_off -rule UNUSEDPARAM -file "*rtl/odc_pkg.sv"

// The field name follows the CTRL.REFERENCE register field. No C++ model is built from the RTL.
lint_off -rule SYMRSVDWORD -file "*rtl/odc_pkg.sv" -match "*reference*"

// The operand fields of the executing micro-op (x_sel, y_sel, sub) were used at its issue, a clock earlier.
lint_off -rule UNUSEDSIGNAL -file "*rtl/odc_seq.sv" -match "*x_op_r*"
