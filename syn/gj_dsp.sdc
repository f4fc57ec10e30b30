# Gwangju-DSP timing constraints, times in ps

set clock_period 2500
create_clock -name clk_i -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk_i]

# Ports other than the clock
set data_inputs [all_inputs -no_clocks]

# Inputs arrive from registers in the neighboring blocks
set_input_delay -max [expr {0.6 * $clock_period}] -clock clk_i $data_inputs
set_input_delay -min [expr {0.1 * $clock_period}] -clock clk_i $data_inputs

# Outputs are captured by registers in the neighboring blocks
set_output_delay -max [expr {0.6 * $clock_period}] -clock clk_i [all_outputs]
set_output_delay -min [expr {0.1 * $clock_period}] -clock clk_i [all_outputs]

set_load 5 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# The reset input feeds only the reset synchronizer, whose release is timed inside the block
set_false_path -from [get_ports rst_ni]
