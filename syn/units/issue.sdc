# Decode and scheduler together, times in ps

set clock_period 2500
create_clock -name clk_i -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk_i]

# Input budgets as fractions of the period
set early_input 0.2
set late_input 0.6
set output_budget 0.3

# Credit inputs with 30 ps, under the fastest clock-to-Q at the fast corner, as the layout does
set hold_input 0.012

# Aligned bundles, redirects and the share settings come straight from registers, and run from
# the control unit's thread state through a few gates
# The load-store unit reports losses and landings from registers, a cycle after the event
set early_ports [get_ports {bundle_i* redirect_i* run_i* share_i* wait_bound_i* mloss_i* mland_i*}]

# Kill and release follow the commit decision. The credit return adds the new accesses that
# finish in bank arbitration to a registered count.
set late_ports [get_ports {kill_i* ctl_release_i* credit_ret_i*}]

set_input_delay -max [expr {$early_input * $clock_period}] -clock clk_i $early_ports
set_input_delay -max [expr {$late_input * $clock_period}] -clock clk_i $late_ports
set_input_delay -min [expr {$hold_input * $clock_period}] -clock clk_i [all_inputs -no_clocks]

# Outputs leave the receiving unit the rest of the period
set_output_delay -max [expr {$output_budget * $clock_period}] -clock clk_i [all_outputs]
set_output_delay -min 0 -clock clk_i [all_outputs]

set_load 5 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]

# Reset is released by the synchronizer at the top
set_false_path -from [get_ports rst_ni]

# One path group per instance
group_path -name u_dec -to [get_cells u_dec.*]
group_path -name u_sched -to [get_cells u_sched.*]
group_path -name outputs -to [all_outputs]
