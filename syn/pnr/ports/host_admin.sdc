# Written by make pnr-ports. Ports handed over through logic, with the delay
# of the neighbour's path (ps)
set_output_delay -clock clk -max 260 [get_ports {o_not_empty}]
set_output_delay -clock clk -max 520 [get_ports {o_ready[0] o_ready[1]}]
