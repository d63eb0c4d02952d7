# Ports handed over through logic, with the delay of the neighbour's path (ps)
set_input_delay -clock clk -max 1450 [get_ports {i_mover_go}]
set_output_delay -clock clk -max 1170 [get_ports {o_mover_want}]
