# Ports handed over through logic, with the delay of the neighbour's path (ps)
set_input_delay -clock clk -max 250 [get_ports {i_admin_not_empty}]
