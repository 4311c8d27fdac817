# Engine clock and port budgets

set clock_period 1739
set clock_port clk
set port_max_delay 520
set input_min_delay 20
set output_min_delay -20

create_clock -name core_clk -period $clock_period [get_ports $clock_port]

set data_inputs [delete_from_list [all_inputs] [get_ports $clock_port]]

# Every port meets a registered partner in the same clock domain (AXI
# register slice, MAC FIFO). A maximum of 30% of the period leaves that side
# its clock-to-output or setup and the top-level wire, and keeps 70% for the
# engine's own first or last stage.
set_input_delay -max $port_max_delay -clock core_clk $data_inputs
set_output_delay -max $port_max_delay -clock core_clk [all_outputs]

# The minimum input delay is a bare flip-flop at the fast corner, and the
# minimum output delay gives the receiving flip-flop 20 ps of hold.
set_input_delay -min $input_min_delay -clock core_clk $data_inputs
set_output_delay -min $output_min_delay -clock core_clk [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
