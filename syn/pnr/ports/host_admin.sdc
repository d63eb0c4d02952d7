# Ports handed over through logic, with the delay of the neighbour's path (ps)
set_output_delay -clock clk -max 300 [get_ports {o_not_empty}]
set_output_delay -clock clk -max 510 [get_ports {o_ready[0] o_ready[1]}]
