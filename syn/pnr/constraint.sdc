# One clock at 390.625 MHz, the 25GBASE-R rate for a 64-bit datapath (ps)
set period 2560
create_clock -name clk -period $period [get_ports i_clk]

# Every port outside the top is a register of a neighbouring unit, so each
# gets a clock-to-output delay as its maximum and a short one as its minimum.
set io_max 200
set io_min 20
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports i_clk]]
set_input_delay -clock clk -max $io_max $data_inputs
set_input_delay -clock clk -min $io_min $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]

# Ports that a neighbouring unit drives or reads through logic take the
# delay of that neighbour's path instead. The exchange direction's scheduler
# and egress (units named with _x) hand each other the same ports as the
# client direction's, so they take the client direction's delays.
if {[info exists ::env(ALB_UNIT)] && [info exists ::env(ALB_ROOT)]} {
  set ports_dir [file join $::env(ALB_ROOT) syn pnr ports]
  set handed [file join $ports_dir $::env(ALB_UNIT).sdc]
  if {![file exists $handed]} {
    set handed [file join $ports_dir [regsub {_x$} $::env(ALB_UNIT) {}].sdc]
  }
  if {[file exists $handed]} {
    source $handed
  }
}

# The reset reaches a unit through the block's reset tree, which no unit
# layout holds. The block constraints take it 200 ps after the edge and give
# the tree 400 ps, so every unit times its reset from 600 ps on, in synthesis
# (whose estimate builds the unit's own tree) and in layout.
set reset_ports [get_ports -quiet i_rst_n]
if {[llength $reset_ports]} {
  set_input_delay -clock clk -max 600 $reset_ports
}
