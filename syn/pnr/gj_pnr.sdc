# Layout constraints of one unit, times in ps

set clock_period 2500
create_clock -name clk_i -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk_i]

# Port budgets as fractions of the period
set early_input 0.2
set late_input 0.6
set operand_input 0.4
set request_input 0.4
set output_budget 0.3
set block_output 0.6
set request_output 0.6
set grant_output 0.4
set hold_output 0.0

# Credit every input with 30 ps, just under the fastest clock-to-Q of a flip-flop at the fast corner
# (32.2 ps, DFFHQNx1 at the smallest slew and load of its table). The receiving unit then checks
# the hold of every path from another unit's register, and a driving unit needs no minimum
# output delay beyond the edge. The RAM macros' outputs change 218 ps after their clock.
set hold_input 0.012

# Collect the input ports that match the patterns, so that a pattern never reaches an output
proc inputs_of {patterns} {
  set inputs [dict create]
  foreach port [all_inputs -no_clocks] {
    dict set inputs [get_full_name $port] 1
  }
  set ports {}
  foreach pattern $patterns {
    foreach port [get_ports -quiet $pattern] {
      if {[dict exists $inputs [get_full_name $port]]} {
        lappend ports $port
      }
    }
  }
  return $ports
}

# Collect the outputs that match the patterns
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
# Each port takes the budget of its driver in the block, as in the unit constraints of
# syn/units. Kill and release follow the commit decision, and the credit return adds the new
# accesses to a registered count. Grants follow arbitration, and read data pass a row or bank
# select after the RAM macros. The DMA forms its beat strobes from the bus handshake and its
# register read data in a read multiplexer. The EX1 guards and scalar operands leave the scalar
# unit's bypass select, the vector register file's V2 write ports carry the kill or the V2 guard,
# and the control register read data leave the control unit's read multiplexer. The top bit of
# ctl_i, its valid bit, is gated by the kill in the scalar unit. Ports that are also ports of the
# block (AXI, APB, interrupts) take the block's own budget, which is as late.
set late_ports [inputs_of {kill_i* ctl_release_i* credit_ret_i* *gnt_i* pm_rdata_i* bank_rdata_i*
  rd_data_i* dma_beat_i* dma_reg_rsp_i*
  ex1_guard_i* ex1_sa_i* ex1_sb_i* alu_wb_i* alu_wb_next_i* cr_rdata_i* ctl_i[97]
  axi_req_i* axi_rsp_i* apb_req_i* irq_i*}]

# Collect the vector operands, which pass the register file's EX1 select
set operand_ports [inputs_of {ex1_va_i* ex1_vb_i*}]
set block_outputs [ports_of {axi_req_o* axi_rsp_o* apb_rsp_o* event_o*}]

# Collect the host port's requests to the banks and the program memory, with their byte mask and
# merged write data. The host port must present them within the first 40% of the period, so that
# the grant can return in the same cycle, and its own run holds its outputs to that.
set request_ports [inputs_of {pm_req_i* pm_wdata_i* host_req_i* host_mask_i*}]
set request_outputs [ports_of {pm_req_o* pm_wdata_o* bank_req_o* bank_mask_o*}]

# Collect the grants, which their receivers take as late inputs at 60% of the period
set grant_outputs [ports_of {*gnt_o*}]

# Find a clock pin of one of the unit's own registers
set tree_pin {}
foreach register [all_registers -edge_triggered -cells] {
  if {[string match "DFF*" [get_property $register ref_name]]} {
    set tree_pin [get_pins -of_objects $register -filter "is_clock"]
    break
  }
}
set tree_reference {}
if {[llength $tree_pin] > 0} {
  set tree_reference [list -reference_pin $tree_pin]
}

# Set maximum and minimum delays on every input, referred to the clock tree
# In the block an input leaves a register on this same clock tree (another unit's, or the reset
# synchronizer), so its delays start at a clock pin of the tree rather than at the ideal edge.
# The block's own inputs take the same reference with their late budget. Against the ideal edge
# the tree's insertion delay counted against every input's hold check, and hold repair ran out
# of buffers on the inputs before it reached the unit's own paths.
set data_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$early_input * $clock_period}] -clock clk_i {*}$tree_reference \
  $data_inputs
if {[llength $late_ports] > 0} {
  set_input_delay -max [expr {$late_input * $clock_period}] -clock clk_i {*}$tree_reference \
    $late_ports
}
if {[llength $operand_ports] > 0} {
  set_input_delay -max [expr {$operand_input * $clock_period}] -clock clk_i {*}$tree_reference \
    $operand_ports
}
if {[llength $request_ports] > 0} {
  set_input_delay -max [expr {$request_input * $clock_period}] -clock clk_i {*}$tree_reference \
    $request_ports
}
set_input_delay -min [expr {$hold_input * $clock_period}] -clock clk_i {*}$tree_reference \
  $data_inputs

# Set maximum and minimum delays on every output, referred to the clock tree
# The receiving register sits on the same tree, so an output is timed against the tree as well.
# Against the ideal edge a path from an input straight to an output lost the insertion delay.
set_output_delay -max [expr {$output_budget * $clock_period}] -clock clk_i {*}$tree_reference \
  [all_outputs]
if {[llength $block_outputs] > 0} {
  set_output_delay -max [expr {$block_output * $clock_period}] -clock clk_i {*}$tree_reference \
    $block_outputs
}
if {[llength $request_outputs] > 0} {
  set_output_delay -max [expr {$request_output * $clock_period}] -clock clk_i {*}$tree_reference \
    $request_outputs
}
if {[llength $grant_outputs] > 0} {
  set_output_delay -max [expr {$grant_output * $clock_period}] -clock clk_i {*}$tree_reference \
    $grant_outputs
}
set_output_delay -min [expr {$hold_output * $clock_period}] -clock clk_i {*}$tree_reference \
  [all_outputs]

# Model the neighbours
set_load 5 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
