# Written by make pnr-ports. Ports handed over through logic, with the delay
# of the neighbour's path (ps)
set_output_delay -clock clk -max 1150 [get_ports {o_avail_next}]
