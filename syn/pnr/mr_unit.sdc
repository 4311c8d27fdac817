# Unit clock and port budgets

set clock_period 1739
set clock_port clk
set reset_port rst
set port_max_delay 520
set input_min_delay 20
set output_min_delay -20

create_clock -name core_clk -period $clock_period [get_ports $clock_port]

# The reset is left untimed here and gets the data budgets after placement,
# once its fanout is buffered.
set data_inputs [all_inputs -no_clocks]
set reset_ports [get_ports -quiet $reset_port]
if {[llength $reset_ports] > 0} {
  set data_inputs [delete_from_list $data_inputs $reset_ports]
}

# Every unit port gets the top-level budgets, whose maximum takes 30% of the
# period for the far side and the wire. A port normally meets a register of a
# neighbouring unit or of the top. The AXI port's s_rd_arready is the
# exception, because it is made combinationally from m_axi_arready and the
# clients' s_rd_arvalid: here its path through the unit is timed between the
# two budgets, and the whole path across units only by the synthesis of the
# full build.
set_input_delay -max $port_max_delay -clock core_clk $data_inputs
set_output_delay -max $port_max_delay -clock core_clk [all_outputs]

# Minimum delays give a bare flip-flop at the fast corner on inputs, and
# 20 ps of hold to the receiving flip-flop on outputs.
set_input_delay -min $input_min_delay -clock core_clk $data_inputs
set_output_delay -min $output_min_delay -clock core_clk [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
