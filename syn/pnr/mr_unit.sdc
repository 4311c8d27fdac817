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

# Every unit port meets a register of a neighbouring unit or of the top, so
# the top-level budgets apply to it. The maximum takes 30% of the period for
# the far side and the wire.
set_input_delay -max $port_max_delay -clock core_clk $data_inputs
set_output_delay -max $port_max_delay -clock core_clk [all_outputs]

# Minimum delays give a bare flip-flop at the fast corner on inputs, and
# 20 ps of hold to the receiving flip-flop on outputs.
set_input_delay -min $input_min_delay -clock core_clk $data_inputs
set_output_delay -min $output_min_delay -clock core_clk [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
