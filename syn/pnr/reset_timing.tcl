# Reset budgets after placement

# Give the reset the data budgets once placement has buffered its fanout
set reset_ports [get_ports -quiet rst]
if {[llength $reset_ports] > 0} {
  set_input_delay -max 520 -clock core_clk $reset_ports
  set_input_delay -min 20 -clock core_clk $reset_ports
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $reset_ports
}
