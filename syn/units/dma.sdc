# DMA engine alone, times in ps

set clock_period 2500
create_clock -name clk_i -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk_i]

# Input budgets as fractions of the period
set early_input 0.2
set late_input 0.6
set output_budget 0.3

# Credit inputs with 30 ps, under the fastest clock-to-Q at the fast corner, as the layout does
set hold_input 0.012

# Every other input comes straight from a register
set_input_delay -max [expr {$early_input * $clock_period}] -clock clk_i [all_inputs -no_clocks]

# Grants follow bank arbitration, the read data pass the bank select after the RAM macros, and the
# bus comes from outside the block. The read valid (rd_valid_i) and the control register writes
# (crw_i) leave registers and keep the early budget.
set late_ports [get_ports {wr_gnt_i* rd_gnt_i* rd_data_i* axi_rsp_i*}]
set_input_delay -max [expr {$late_input * $clock_period}] -clock clk_i $late_ports
set_input_delay -min [expr {$hold_input * $clock_period}] -clock clk_i [all_inputs -no_clocks]

# Outputs leave the receiving unit the rest of the period
set_output_delay -max [expr {$output_budget * $clock_period}] -clock clk_i [all_outputs]
set_output_delay -min 0 -clock clk_i [all_outputs]

set_load 5 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]

# Reset is released by the synchronizer at the top
set_false_path -from [get_ports rst_ni]
