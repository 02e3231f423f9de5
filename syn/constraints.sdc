set clk_period 12.5
set setup_uncertainty 0.25
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk]
set_clock_uncertainty -hold 0.05 [get_clocks clk]

# A unit taken as top has only some of the block's ports, so a group may be
# empty and is then skipped.
proc port_group {patterns} {
  set ports {}
  foreach pattern $patterns {
    foreach port [get_ports -quiet $pattern] {
      lappend ports $port
    }
  }
  return $ports
}

proc port_delay {direction ports max min} {
  if {[llength $ports] == 0} {
    return
  }
  if {$direction == "input"} {
    set_input_delay -clock clk -max $max $ports
    set_input_delay -clock clk -min $min $ports
  } else {
    set_output_delay -clock clk -max $max $ports
    set_output_delay -clock clk -min $min $ports
  }
}

# port groups
set sample_ports [port_group {ant0_i* ant0_q* ant0_valid ant1_i* ant1_q* ant1_valid}]
set reset_ports [port_group {rst_n}]
set apb_in_ports [port_group {paddr* psel penable pwrite pwdata* pstrb* pprot*}]
set apb_out_ports [port_group {prdata* pready pslverr}]
set irq_ports [port_group {irq}]
set gain_ports [port_group {gain_index* gain_freeze}]
set ready_ports [port_group {m_axis_tready}]
set stream_out_ports [port_group {m_axis_tvalid m_axis_tdata* m_axis_tkeep* m_axis_tlast m_axis_tuser*}]

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.02 [all_outputs]

# inputs
port_delay input $sample_ports 3.75 0.3
port_delay input $reset_ports 3.75 0.3
port_delay input $apb_in_ports 6.25 0.3
port_delay input $ready_ports 5.0 0.3

# outputs
port_delay output $apb_out_ports 6.25 -0.2
port_delay output $irq_ports 3.75 -0.2
port_delay output $gain_ports 5.0 -0.2
port_delay output $stream_out_ports 3.75 -0.2

# Ports of a unit taken as top face another unit, and a path between two units
# shares one period. The unit that launches it and the unit that captures it
# get 4.0 ns each, and a unit that passes it from an input to an output without
# a register (a ready formed from the beat it gates) gets 4.25 ns. Each port
# delay is the rest of the period, so the two sides of every port add up to one
# period for a path through at most one such unit.
set unit_share 4.0
set pass_share 4.25
set unit_port_delay [expr {$clk_period - $setup_uncertainty - $unit_share}]

set block_ports [concat $sample_ports $reset_ports $apb_in_ports $ready_ports \
  $apb_out_ports $irq_ports $gain_ports $stream_out_ports]
set unit_inputs {}
foreach port $data_inputs {
  if {[lsearch -exact $block_ports $port] < 0} {
    lappend unit_inputs $port
  }
}
set unit_outputs {}
foreach port [all_outputs] {
  if {[lsearch -exact $block_ports $port] < 0} {
    lappend unit_outputs $port
  }
}
port_delay input $unit_inputs $unit_port_delay 0.3
port_delay output $unit_outputs $unit_port_delay -0.2

# A max delay between two ports still counts both port delays and the
# uncertainty, so they are added to the pass share.
if {[llength $unit_inputs] > 0 && [llength $unit_outputs] > 0} {
  set_max_delay [expr {$pass_share + 2 * $unit_port_delay + $setup_uncertainty}] \
    -from $unit_inputs -to $unit_outputs
}
