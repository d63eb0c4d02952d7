# Written by make pnr-ports. Ports handed over through logic, with the delay
# of the neighbour's path (ps)
set_input_delay -clock clk -max 1420 [get_ports {i_mover_go}]
set_output_delay -clock clk -max 30 [get_ports {o_place[0] o_place[13] o_place[14] o_place[15] o_place[16] o_place[17] o_place[1] o_place[2] o_place[3] o_place[4] o_place[5] o_place[6] o_place[7]}]
set_output_delay -clock clk -max 1150 [get_ports {o_place_found}]
set_output_delay -clock clk -max 1290 [get_ports {o_mover_want}]
