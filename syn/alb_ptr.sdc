# 390.625 MHz, the 25GBASE-R rate for a 64-bit datapath (ASAP7 times in ps)
set period 2560
create_clock -name clk -period $period [get_ports i_clk]

# Every port has separate maximum and minimum delays against the one clock
set_input_delay -clock clk -max [expr {0.25 * $period}] [all_inputs]
set_input_delay -clock clk -min 20 [all_inputs]
set_output_delay -clock clk -max [expr {0.25 * $period}] [all_outputs]
set_output_delay -clock clk -min 20 [all_outputs]

# The reset is distributed by a buffer tree that only exists after placement,
# so before placement it is not timed; the layout times it with its own delays.
if {![info exists ::env(ALB_TIME_RESET)]} {
  set_false_path -from [get_ports i_rst_n]
}
