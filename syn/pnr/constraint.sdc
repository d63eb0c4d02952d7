# One clock at 390.625 MHz, the 25GBASE-R rate for a 64-bit datapath (ps)
set period 2560
create_clock -name clk -period $period [get_ports i_clk]

# The R6 and L0 to L2 stages have dies sized by their pins, so their clock
# trees are long (up to 540 ps at the slow corner). The registers beyond their
# ports hang off the block tree that is balanced with their own, so every
# delay at their ports is counted from the clock at one of their registers
# instead of the edge at the port. Counted from the port, their inputs needed
# hold buffer chains that sat on the paths that setup needs. The reference
# takes the maximum and minimum alike, because a port delay that names only
# one bound is read as both.
set port_reference {}
if {[info exists ::env(ALB_UNIT)] && $::env(ALB_UNIT) in {risk_r6 risk_l0_l2}} {
  set register_clocks [all_registers -clock_pins]
  if {[llength $register_clocks]} {
    set port_reference [list -reference_pin [lindex $register_clocks 0]]
  }
}

# Every port outside the top is a register of a neighbouring unit, so each
# gets a clock-to-output delay as its maximum and a short one as its minimum.
set io_max 200
set io_min 20
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports i_clk]]
set_input_delay -clock clk -max $io_max {*}$port_reference $data_inputs
set_input_delay -clock clk -min $io_min {*}$port_reference $data_inputs
set_output_delay -clock clk -max $io_max {*}$port_reference [all_outputs]
set_output_delay -clock clk -min $io_min {*}$port_reference [all_outputs]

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
  if {[file exists $handed] && ![llength $port_reference]} {
    source $handed
  } elseif {[file exists $handed]} {
    # Same delays, counted from the reference register
    set file [open $handed]
    foreach line [split [read $file] \n] {
      if {[regexp {^set_(input|output)_delay } $line]} {
        eval $line $port_reference
      }
    }
    close $file
  }
}

# The reset reaches a unit through the block's reset tree, which no unit
# layout holds. The block constraints take it 200 ps after the edge and give
# the tree 400 ps, so every unit times its reset from 600 ps on, in synthesis
# (whose estimate builds the unit's own tree) and in layout.
set reset_ports [get_ports -quiet i_rst_n]
if {[llength $reset_ports]} {
  set_input_delay -clock clk -max 600 {*}$port_reference $reset_ports
}
