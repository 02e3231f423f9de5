set clk_period 12.5
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 0.25 [get_clocks clk]
set_clock_uncertainty -hold 0.05 [get_clocks clk]

# port groups
set sample_ports [get_ports {ant0_i* ant0_q* ant0_valid ant1_i* ant1_q* ant1_valid}]
set apb_in_ports [get_ports {paddr* psel penable pwrite pwdata* pstrb* pprot*}]
set apb_out_ports [get_ports {prdata* pready pslverr}]
set gain_ports [get_ports {gain_index* gain_freeze}]
set stream_out_ports [get_ports {m_axis_tvalid m_axis_tdata* m_axis_tkeep* m_axis_tlast m_axis_tuser*}]

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.02 [all_outputs]

# inputs
set_input_delay -clock clk -max 3.75 $sample_ports
set_input_delay -clock clk -min 0.3 $sample_ports
set_input_delay -clock clk -max 3.75 [get_ports rst_n]
set_input_delay -clock clk -min 0.3 [get_ports rst_n]
set_input_delay -clock clk -max 6.25 $apb_in_ports
set_input_delay -clock clk -min 0.3 $apb_in_ports
set_input_delay -clock clk -max 5.0 [get_ports m_axis_tready]
set_input_delay -clock clk -min 0.3 [get_ports m_axis_tready]

# outputs
set_output_delay -clock clk -max 6.25 $apb_out_ports
set_output_delay -clock clk -min -0.2 $apb_out_ports
set_output_delay -clock clk -max 3.75 [get_ports irq]
set_output_delay -clock clk -min -0.2 [get_ports irq]
set_output_delay -clock clk -max 5.0 $gain_ports
set_output_delay -clock clk -min -0.2 $gain_ports
set_output_delay -clock clk -max 3.75 $stream_out_ports
set_output_delay -clock clk -min -0.2 $stream_out_ports
