# Otley-DC timing constraints (ASAP7 library units: ps)

# Clock, 533.33 MHz
set clock_period 1875
create_clock -name clk -period $clock_period [get_ports i_clk]
# Keep 50 ps for setup and take 20 ps for hold. Jitter does not enter a hold
# check, which launches and captures on the same edge, and skew is taken from
# the propagated clock after clock-tree synthesis.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Data inputs and outputs, with separate minimum and maximum delays
set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports i_rst_n]]
set_input_delay -clock clk -max 400 $data_inputs
set_input_delay -clock clk -min 50 $data_inputs
set_output_delay -clock clk -max 400 [all_outputs]
set_output_delay -clock clk -min 50 [all_outputs]

# Reset to the APB response and the interrupt
# o_pready, o_pslverr and o_irq are gated by i_rst_n, so that no transfer
# completes in a clock of reset. The reset comes from a register on clk, so this
# path from an input to outputs is timed with the delays of the data pins. Its
# paths into the registers are left untimed, because the reset net is unbuffered
# until placement. Before placement each timed path is one gate behind the port.
set_input_delay -clock clk -max 400 [get_ports i_rst_n]
set_input_delay -clock clk -min 50 [get_ports i_rst_n]
set_false_path -from [get_ports i_rst_n] -to [all_registers]
