# Vector register file alone, times in ps

set clock_period 2500
create_clock -name clk_i -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk_i]

# Input budgets as fractions of the period
set early_input 0.2
set late_input 0.6
set output_budget 0.3

# Credit inputs with 30 ps, under the fastest clock-to-Q at the fast corner, as the layout does
set hold_input 0.012

# Operations in RD, debug requests, the MAC write ports, the V2 bypass ports and the load lanes come from registers
# The MAC and lane writes of the next cycle are decoded from registers in their units
set early_ports [get_ports {rd_op_i* dbg_*_i* mac_wb_i* mac_wb_next_i* mac_wdata_i* alu_bypass_i* alu_wdata_i* lane_i* lane_next_i* lane_data_i*}]

# The latency-1 V2 write is gated by the commit decision of its own cycle, and the V2 writes of
# the next cycle carry the guard of the V2 operation in EX1
set late_ports [get_ports {alu_wb_i* alu_wb_next_i*}]

set_input_delay -max [expr {$early_input * $clock_period}] -clock clk_i $early_ports
set_input_delay -max [expr {$late_input * $clock_period}] -clock clk_i $late_ports
set_input_delay -min [expr {$hold_input * $clock_period}] -clock clk_i [all_inputs -no_clocks]

# Outputs leave the receiving unit the rest of the period
set_output_delay -max [expr {$output_budget * $clock_period}] -clock clk_i [all_outputs]
set_output_delay -min 0 -clock clk_i [all_outputs]

# The EX1 operands must leave the register file by the operand budget, which the vector units
# take as the input delay of their operand ports. The write data arrive with the early budget,
# drive every read port, the write-through and the register inputs, and then pass one AND-OR of
# the registered selects, which takes about 400 ps.
set operand_budget 0.4
set_output_delay -max [expr {(1.0 - $operand_budget) * $clock_period}] -clock clk_i \
    [get_ports {ex1_va_o* ex1_vb_o*}]

set_load 5 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]

# Reset is released by the synchronizer at the top
set_false_path -from [get_ports rst_ni]
