# Written by make pnr-ports. Ports handed over through logic, with the delay
# of the neighbour's path (ps)
set_input_delay -clock clk -max 270 [get_ports {i_wr_slot i_wr_way}]
