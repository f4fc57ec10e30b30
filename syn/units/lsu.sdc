# Load-store unit alone, times in ps

set clock_period 2500
create_clock -name clk_i -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk_i]

# Input budgets as fractions of the period
set early_input 0.2
set late_input 0.6
set request_input 0.4
set output_budget 0.3
set grant_output 0.4

# Credit inputs with 30 ps, under the fastest clock-to-Q at the fast corner, as the layout does
set hold_input 0.012

# Inputs are early unless set below. Requests, store data, the DMA streams and the host write data
# come from registers through the DMA's and the host's queue selects, and the DMA's oldest-line
# banks (dma_wr_oldest_i, dma_rd_oldest_i) from the streams' line-order registers through an
# encoder.
set_input_delay -max [expr {$early_input * $clock_period}] -clock clk_i [all_inputs -no_clocks]

# Kill follows the commit decision
set late_ports [get_ports {kill_i*}]

# The host request and byte mask pass the host port's decode and engine select, which the host
# port's own run holds to the first 40% of the period
set request_ports [get_ports {host_req_i* host_mask_i*}]

set_input_delay -max [expr {$late_input * $clock_period}] -clock clk_i $late_ports
set_input_delay -max [expr {$request_input * $clock_period}] -clock clk_i $request_ports
set_input_delay -min [expr {$hold_input * $clock_period}] -clock clk_i [all_inputs -no_clocks]

# Outputs leave the receiving unit the rest of the period
set_output_delay -max [expr {$output_budget * $clock_period}] -clock clk_i [all_outputs]

# Hold the grants to the first 60% of the period, as their receivers take them late
set_output_delay -max [expr {$grant_output * $clock_period}] -clock clk_i [get_ports {*gnt_o*}]
set_output_delay -min 0 -clock clk_i [all_outputs]

set_load 5 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]

# Reset is released by the synchronizer at the top
set_false_path -from [get_ports rst_ni]
