# Vector MAC alone, times in ps

set clock_period 2500
create_clock -name clk_i -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk_i]

# Input budgets as fractions of the period
set early_input 0.2
set late_input 0.6
set output_budget 0.3

# Credit inputs with 30 ps, under the fastest clock-to-Q at the fast corner, as the layout does
set hold_input 0.012

# Operations and control register writes come from registers
set early_ports [get_ports {rd_op_i* crw_i*}]

# The vector operands pass the register file's EX1 select, whose output budget in vrf.sdc
# gives the same figure
set operand_input 0.4
set operand_ports [get_ports {ex1_va_i* ex1_vb_i*}]

# Kill follows the commit decision, and the guards and the scalar operand leave the scalar unit's
# EX1 bypass select
set late_ports [get_ports {kill_i* ex1_guard_i* ex1_sb_i*}]

set_input_delay -max [expr {$early_input * $clock_period}] -clock clk_i $early_ports
set_input_delay -max [expr {$late_input * $clock_period}] -clock clk_i $late_ports
set_input_delay -max [expr {$operand_input * $clock_period}] -clock clk_i $operand_ports
set_input_delay -min [expr {$hold_input * $clock_period}] -clock clk_i [all_inputs -no_clocks]

# Outputs leave the receiving unit the rest of the period
set_output_delay -max [expr {$output_budget * $clock_period}] -clock clk_i [all_outputs]
set_output_delay -min 0 -clock clk_i [all_outputs]

set_load 5 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]

# Reset is released by the synchronizer at the top
set_false_path -from [get_ports rst_ni]

# Debug requests come from registers in the control unit
set_input_delay -max [expr {$early_input * $clock_period}] -clock clk_i [get_ports {dbg_*_i*}]
