# The reset tree is buffered by now, so the false path of the constraints is
# lifted and the reset is timed by its own port delays from here on.
set reset_port [get_ports i_rst_n]
unset_path_exceptions -from $reset_port
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $reset_port

foreach bound {max min} {
  if {[llength [find_timing_paths -from $reset_port -path_delay $bound]] == 0} {
    error "time_reset.tcl: no $bound path is timed from i_rst_n"
  }
}
