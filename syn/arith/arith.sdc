# Standalone timing of the risk arithmetic modules, one clock at 390.625 MHz.
# Times are in picoseconds, the unit of the ASAP7 libraries.
set clock_period 2560
set io_delay 200

create_clock -name core_clk -period $clock_period [get_ports i_clk]

# Inputs are driven by registers of the decision pipeline and every output is
# a register, so the ports get a clock-to-output delay each and no more.
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports i_clk]]
set_input_delay $io_delay -clock core_clk $data_inputs
set_output_delay $io_delay -clock core_clk [all_outputs]
