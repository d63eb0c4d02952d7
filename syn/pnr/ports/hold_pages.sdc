# Written by make pnr-ports. Ports handed over through logic, with the delay
# of the neighbour's path (ps)
set_input_delay -clock clk -max 540 [get_ports {i_read_page[0] i_read_page[10] i_read_page[11] i_read_page[12] i_read_page[13] i_read_page[14] i_read_page[15] i_read_page[16] i_read_page[17] i_read_page[1] i_read_page[2] i_read_page[3] i_read_page[4] i_read_page[5] i_read_page[6] i_read_page[7] i_read_page[8] i_read_page[9]}]
set_input_delay -clock clk -max 650 [get_ports {i_alloc_count[1]}]
set_input_delay -clock clk -max 740 [get_ports {i_alloc_count[0]}]
set_output_delay -clock clk -max 160 [get_ports {o_read_next[0] o_read_next[10] o_read_next[11] o_read_next[12] o_read_next[13] o_read_next[14] o_read_next[15] o_read_next[16] o_read_next[17] o_read_next[1] o_read_next[2] o_read_next[3] o_read_next[4] o_read_next[5] o_read_next[6] o_read_next[7] o_read_next[8] o_read_next[9]}]
set_output_delay -clock clk -max 250 [get_ports {o_alloc_page[10] o_alloc_page[11] o_alloc_page[12] o_alloc_page[13] o_alloc_page[14] o_alloc_page[15] o_alloc_page[16] o_alloc_page[17] o_alloc_page[6] o_alloc_page[9]}]
