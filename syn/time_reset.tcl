# The reset tree is buffered by now, so the reset input gets the same port
# budget as the data inputs.
set reset_port [get_ports i_rst_n]
set reset_period [get_property [get_clocks clk] period]

set_input_delay -clock clk -max [expr {0.2 * $reset_period}] $reset_port
set_input_delay -clock clk -min 20 $reset_port
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $reset_port
