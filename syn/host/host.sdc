# Standalone timing of the host unit, one clock at 390.625 MHz.
# Times are in picoseconds, the unit of the ASAP7 libraries.
set clock_period 2560
set io_delay 200

create_clock -name core_clk -period $clock_period [get_ports i_clk]

# Inputs come from registers in the other units and on the host side, and
# outputs leave from registers except the ready signals.
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports i_clk]]
set_input_delay -max $io_delay -clock core_clk $data_inputs
set_input_delay -min 20 -clock core_clk $data_inputs
set_output_delay -max $io_delay -clock core_clk [all_outputs]
set_output_delay -min 20 -clock core_clk [all_outputs]

# The reset tree is built at placement, so it is not timed before it
set_false_path -from [get_ports i_rst_n]
