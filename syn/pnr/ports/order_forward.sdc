# Ports handed over through logic, with the delay of the neighbour's path (ps)
set_output_delay -clock clk -max 0 [get_ports {o_l2_index[13] o_l2_index[14] o_l2_index[15] o_l2_index[16] o_l2_index[17] o_l2_index[18] o_l2_index[19] o_l2_index[20] o_l2_index[21] o_l2_index[22] o_l2_index[23] o_l2_index[24] o_l2_index[25]}]
set_output_delay -clock clk -max 30 [get_ports {o_l2_index[0] o_l2_index[10] o_l2_index[11] o_l2_index[12] o_l2_index[1] o_l2_index[2] o_l2_index[3] o_l2_index[4] o_l2_index[5] o_l2_index[6] o_l2_index[7] o_l2_index[8] o_l2_index[9]}]
set_output_delay -clock clk -max 630 [get_ports {o_l2_present[0]}]
set_output_delay -clock clk -max 690 [get_ports {o_l2_present[1]}]
