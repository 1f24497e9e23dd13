# Engine clock, five times the 16.368 MHz reference
set clock_period 12.219
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 0.25 [get_clocks clk]

# Ports, found by direction so that a unit synthesized on its own is timed too
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_name $port] ne "rst_ni"} {
    lappend data_inputs $port
  }
}
set data_outputs [all_outputs]

# APB and sample ports against the engine clock
set_input_delay -clock clk -max [expr {0.30 * $clock_period}] $data_inputs
set_input_delay -clock clk -min 0.50 $data_inputs
set_output_delay -clock clk -max [expr {0.30 * $clock_period}] $data_outputs
set_output_delay -clock clk -min 0.20 $data_outputs

# The reset port only feeds the two-stage synchronizer, which takes it as an
# asynchronous input, so no path from the port is timed
set_input_delay -clock clk -max [expr {0.30 * $clock_period}] [get_ports rst_ni]
set_input_delay -clock clk -min 0.50 [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]

# Port environment
set_load 0.01 $data_outputs
set_driving_cell -lib_cell sg13g2_buf_2 -pin X [all_inputs -no_clocks]
