# Written by make pnr-ports. Ports handed over through logic, with the delay
# of the neighbour's path (ps)
set_input_delay -clock clk -max 410 [get_ports {i_report_take}]
set_output_delay -clock clk -max 70 [get_ports {o_report[1548] o_report[1549]}]
