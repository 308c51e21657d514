# DSP clock 332.03 MHz; ASAP7 time unit is the picosecond
set period 3012
set clock_port [get_ports -quiet clk_dsp]
if {[llength $clock_port] > 0} {
  create_clock -name clk_dsp -period $period $clock_port
} else {
  # Combinational units are timed between virtual registers
  create_clock -name clk_dsp -period $period
}

set data_inputs {}
foreach port [all_inputs] {
  if {[lsearch -exact {clk_dsp pclk} [get_full_name $port]] < 0} {
    lappend data_inputs $port
  }
}
set_input_delay -clock clk_dsp -max 300 $data_inputs
set_input_delay -clock clk_dsp -min 20 $data_inputs
set_output_delay -clock clk_dsp -max 300 [all_outputs]
set_output_delay -clock clk_dsp -min 20 [all_outputs]

set pclk_port [get_ports -quiet pclk]
if {[llength $pclk_port] > 0} {
  create_clock -name pclk -period 5000 $pclk_port
  # The domains meet only in the synchronizer cells
  set_clock_groups -asynchronous -group clk_dsp -group pclk
}
