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

# One path group per unit instance, each ending at the unit's registers and RAM macros.
# The leading wildcard also finds the instances under the small build's wrapper.
group_path -name u_rst_sync -to [get_cells *u_rst_sync.*]
group_path -name u_fetch -to [get_cells *u_fetch.*]
group_path -name u_dec -to [get_cells *u_dec.*]
group_path -name u_sched -to [get_cells *u_sched.*]
group_path -name u_scalar -to [get_cells *u_scalar.*]
group_path -name u_agu -to [get_cells *u_agu.*]
group_path -name u_vrf -to [get_cells *u_vrf.*]
group_path -name u_vmac -to [get_cells *u_vmac.*]
group_path -name u_valu -to [get_cells *u_valu.*]
group_path -name u_lsu -to [get_cells *u_lsu.*]
group_path -name u_dma -to [get_cells *u_dma.*]
group_path -name u_host -to [get_cells *u_host.*]
group_path -name u_ctrl -to [get_cells *u_ctrl.*]

# Paths that leave the block
group_path -name outputs -to [all_outputs]
