# 390.625 MHz, the 25GBASE-R rate for a 64-bit datapath (ASAP7 times in ps)
set period 2560
create_clock -name clk -period $period [get_ports i_clk]

# Every port has separate maximum and minimum delays against the one clock
set_input_delay -clock clk -max [expr {0.25 * $period}] [all_inputs]
set_input_delay -clock clk -min 20 [all_inputs]
set_output_delay -clock clk -max [expr {0.25 * $period}] [all_outputs]
set_output_delay -clock clk -min 20 [all_outputs]

# The reset is a synchronous data input with a budget of its own. It must
# reach the pin 200 ps after the edge, which leaves its buffer tree 400 ps to
# reach the units, whose layouts time their part of the path from 600 ps on.
set_input_delay -clock clk -max 200 [get_ports i_rst_n]
