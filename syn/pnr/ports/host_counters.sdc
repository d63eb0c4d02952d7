# Written by make pnr-ports. Ports handed over through logic, with the delay
# of the neighbour's path (ps)
set_output_delay -clock clk -max 70 [get_ports {o_read_value[18] o_read_value[19] o_read_value[21] o_read_value[22] o_read_value[24] o_read_value[27] o_read_value[28]}]
set_output_delay -clock clk -max 80 [get_ports {o_read_value[16] o_read_value[17] o_read_value[20] o_read_value[23] o_read_value[25] o_read_value[26] o_read_value[29] o_read_value[30] o_read_value[31]}]
set_output_delay -clock clk -max 120 [get_ports {o_read_value[11] o_read_value[13] o_read_value[14] o_read_value[15] o_read_value[37] o_read_value[41] o_read_value[43] o_read_value[45] o_read_value[46] o_read_value[47] o_read_value[5] o_read_value[9]}]
set_output_delay -clock clk -max 140 [get_ports {o_read_value[10] o_read_value[12] o_read_value[36] o_read_value[38] o_read_value[39] o_read_value[40] o_read_value[42] o_read_value[44] o_read_value[4] o_read_value[6] o_read_value[7] o_read_value[8]}]
set_output_delay -clock clk -max 190 [get_ports {o_read_value[1] o_read_value[33]}]
set_output_delay -clock clk -max 220 [get_ports {o_read_value[0] o_read_value[2] o_read_value[32] o_read_value[34]}]
set_output_delay -clock clk -max 230 [get_ports {o_read_value[35]}]
set_output_delay -clock clk -max 240 [get_ports {o_read_value[3]}]
