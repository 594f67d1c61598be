# M36: reset value of the monitor's step_q_r
# Both designs start from the state after one reset clock, because every register of odc_monitor is reset
# and the mutant differs only in a reset value. step_q_r, diff_valid_r and stale are left unmatched, so the
# proof runs through the clock after reset, where diff_valid_r is 0 and masks step_q_r.

[gold]
read_slang orig/rtl/odc_pkg.sv orig/rtl/odc_monitor.sv --top odc_monitor
prep -top odc_monitor
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w odc_monitor

[gate]
read_slang rtl/odc_pkg.sv rtl/odc_monitor.sv --top odc_monitor
prep -top odc_monitor
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w odc_monitor

[match odc_monitor]
gold-nomatch step_q_r
gate-nomatch step_q_r
gold-nomatch diff_valid_r
gate-nomatch diff_valid_r
gold-nomatch stale
gate-nomatch stale

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
xprop off
