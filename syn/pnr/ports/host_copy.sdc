# Written by make pnr-ports. Ports handed over through logic, with the delay
# of the neighbour's path (ps)
set_output_delay -clock clk -max 640 [get_ports {s_tready}]
