# Layout constraints of one unit, times in ps

set clock_period 2500
create_clock -name clk_i -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk_i]

# Port budgets as fractions of the period
set early_input 0.2
set late_input 0.6
set output_budget 0.3
set block_output 0.6
set hold_input 0.05
set hold_output 0.0

# Collect ports by pattern
proc ports_of {patterns} {
  set ports {}
  foreach pattern $patterns {
    foreach port [get_ports -quiet $pattern] {
      lappend ports $port
    }
  }
  return $ports
}

# Collect the late inputs
# Kill and release follow the commit decision, the memory reports and grants follow bank
# arbitration, and host requests are formed in the cycle they arrive. Ports that are also
# ports of the block (AXI, APB, interrupts) take the block's own budget, which is as late.
set late_ports [ports_of {kill_i* ctl_release_i* mloss_i* mland_i* credit_ret_i* *gnt_i* pm_req_i* pm_wdata_i* host_*_i* axi_req_i* axi_rsp_i* apb_req_i* irq_i*}]
set block_outputs [ports_of {axi_req_o* axi_rsp_o* apb_rsp_o* event_o*}]

# Set maximum and minimum delays on every input
set data_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$early_input * $clock_period}] -clock clk_i $data_inputs
if {[llength $late_ports] > 0} {
  set_input_delay -max [expr {$late_input * $clock_period}] -clock clk_i $late_ports
}
set_input_delay -min [expr {$hold_input * $clock_period}] -clock clk_i $data_inputs

# Refer the reset to the clock tree
# The reset leaves the block's synchronizer, a register on this same clock tree, so both of its
# delays start at the clock pin of one of the unit's own registers rather than at the ideal edge.
# Without that, the tree's insertion delay counts against the reset's removal check alone.
set reset_ports [get_ports -quiet rst_ni]
set reset_reference {}
foreach register [all_registers -edge_triggered -cells] {
  if {[string match "DFF*" [get_property $register ref_name]]} {
    set reset_reference [get_pins -of_objects $register -filter "is_clock"]
    break
  }
}
if {[llength $reset_ports] > 0 && [llength $reset_reference] > 0} {
  set_input_delay -max [expr {$early_input * $clock_period}] -clock clk_i \
    -reference_pin $reset_reference $reset_ports
  set_input_delay -min [expr {$hold_input * $clock_period}] -clock clk_i \
    -reference_pin $reset_reference $reset_ports
}

# Set maximum and minimum delays on every output
set_output_delay -max [expr {$output_budget * $clock_period}] -clock clk_i [all_outputs]
if {[llength $block_outputs] > 0} {
  set_output_delay -max [expr {$block_output * $clock_period}] -clock clk_i $block_outputs
}
set_output_delay -min [expr {$hold_output * $clock_period}] -clock clk_i [all_outputs]

# Model the neighbours
set_load 5 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
