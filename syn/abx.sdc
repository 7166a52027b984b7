# Abony-MXU timing constraints, times in ps

set clock_period 1740
create_clock -name clk -period $clock_period [get_ports i_clk]

# Fabric registers on the far side of every port
set in_max [expr {0.30 * $clock_period}]
set in_min [expr {0.05 * $clock_period}]
set out_max [expr {0.30 * $clock_period}]
set out_min [expr {0.02 * $clock_period}]
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay -clock clk -max $in_max $data_inputs
set_input_delay -clock clk -min $in_min $data_inputs
set_output_delay -clock clk -max $out_max [all_outputs]
set_output_delay -clock clk -min $out_min [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
