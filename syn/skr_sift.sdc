# Times in picoseconds, the unit of the ASAP7 libraries.
set clk_period 1739
set clk_port [get_ports i_clk]

create_clock -name clk -period $clk_period $clk_port
set_clock_uncertainty 40 [get_clocks clk]

# PORT BUDGETS
# The bus fabric on the far side of every port is taken to be registered, and
# to use no more than a fifth of the period before or after its own flops.
set in_max [expr {0.2 * $clk_period}]
set in_min 20
set out_max [expr {0.2 * $clk_period}]
set out_min 0

# The reset input is left untimed here because its net is unbuffered until
# placement, and syn/time_reset.tcl times it from clock tree synthesis on.
set data_inputs [get_ports -filter "direction == input && name != i_clk && name != i_rst_n" *]

set_input_delay -clock clk -max $in_max $data_inputs
set_input_delay -clock clk -min $in_min $data_inputs
set_output_delay -clock clk -max $out_max [all_outputs]
set_output_delay -clock clk -min $out_min [all_outputs]

# PORT LOADS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.0 [all_outputs]
