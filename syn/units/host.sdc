# Host port alone, times in ps

set clock_period 2500
create_clock -name clk_i -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk_i]

# Input budgets as fractions of the period
set early_input 0.2
set late_input 0.6
set output_budget 0.3
set request_output 0.6

# Credit inputs with 30 ps, under the fastest clock-to-Q at the fast corner, as the layout does
set hold_input 0.012

# Every other input comes straight from a register
set_input_delay -max [expr {$early_input * $clock_period}] -clock clk_i [all_inputs -no_clocks]

# Grants follow arbitration in the front end and the banks, the read data pass the row or bank
# select after the RAM macros, and the bus comes from outside the block. The bank read valid
# (bank_rvalid_i) leaves a register in the load-store unit and keeps the early budget.
set late_ports [get_ports {pm_gnt_i* pm_rdata_i* bank_gnt_i* bank_rdata_i* axi_req_i*}]
set_input_delay -max [expr {$late_input * $clock_period}] -clock clk_i $late_ports
set_input_delay -min [expr {$hold_input * $clock_period}] -clock clk_i [all_inputs -no_clocks]

# Outputs leave the receiving unit the rest of the period
set_output_delay -max [expr {$output_budget * $clock_period}] -clock clk_i [all_outputs]

# Hold the requests to the banks and the program memory to the first 40% of the period, the
# budget that the load-store unit and the front end give them, so that the grant can return in
# the same cycle
set request_ports [get_ports {pm_req_o* pm_wdata_o* bank_req_o* bank_mask_o*}]
set_output_delay -max [expr {$request_output * $clock_period}] -clock clk_i $request_ports
set_output_delay -min 0 -clock clk_i [all_outputs]

set_load 5 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]

# Reset is released by the synchronizer at the top
set_false_path -from [get_ports rst_ni]
