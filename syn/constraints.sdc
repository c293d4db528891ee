# Scorpius-CABAC timing constraints

# Clock, in picoseconds for ASAP7
set clk_period 2780
create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty -setup 100 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# Port budgets: the AXI and APB fabric takes 40% of the cycle at most
set io_max [expr {0.4 * $clk_period}]
set io_min 20
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]

set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min [expr {-$io_min}] -clock clk [all_outputs]

# Drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.0 [all_outputs]
