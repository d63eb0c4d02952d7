# Written by make pnr-ports. Ports handed over through logic, with the delay
# of the neighbour's path (ps)
set_input_delay -clock clk -max 320 [get_ports {i_report[1548]}]
set_input_delay -clock clk -max 340 [get_ports {i_report[1549]}]
set_output_delay -clock clk -max 90 [get_ports {o_report_take}]
