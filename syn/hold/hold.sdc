# Standalone timing of one hold buffer, one clock at 390.625 MHz.
# Times are in picoseconds, the unit of the ASAP7 libraries.
set clock_period 2560
set io_delay 200

create_clock -name core_clk -period $clock_period [get_ports i_clk]

# Inputs come from registers in the decoder, the risk engine and the host
# unit, and outputs leave from registers except the ready signals.
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports i_clk]]
set_input_delay -max $io_delay -clock core_clk $data_inputs
set_input_delay -min 20 -clock core_clk $data_inputs
set_output_delay -max $io_delay -clock core_clk [all_outputs]
set_output_delay -min 20 -clock core_clk [all_outputs]

# The reset reaches the unit through the block's reset tree, which is not
# part of this synthesis. It is timed from 600 ps after the edge, as in the
# unit layouts, which leaves the tree 400 ps behind the block's pin.
set_input_delay -max 600 -clock core_clk [get_ports i_rst_n]
