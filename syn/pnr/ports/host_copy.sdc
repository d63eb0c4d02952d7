# Written by make pnr-ports. Ports handed over through logic, with the delay
# of the neighbour's path (ps)
set_input_delay -clock clk -max 250 [get_ports {s_tvalid}]
set_output_delay -clock clk -max 540 [get_ports {s_tready}]
