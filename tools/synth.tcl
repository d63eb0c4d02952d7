# Synthesis of one block on the ASAP7 slow corner.
# Words: top, file list, SDC, output folder, then NAME=VALUE parameters.
lassign $argv top file_list sdc out_dir
set params [lrange $argv 4 end]
file mkdir $out_dir

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set libs [concat \
  [glob $lib_dir/asap7sc7p5t_{AO,INVBUF,OA,SEQ,SIMPLE}_RVT_SS_nldm_*.lib*] \
  [list $lib_dir/fakeram7_256x256.lib $lib_dir/fakeram7_2048x39.lib $lib_dir/fakeregfile_128x64.lib]]
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $libs

# File list: one path per line, -f for nested lists, +define+ lines
proc read_list {path} {
  set files {}
  set fh [open $path]
  foreach line [split [read $fh] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} continue
    if {[string match "-f *" $line]} {
      set files [concat $files [read_list [string trim [string range $line 3 end]]]]
    } elseif {[string match "+define+*" $line]} {
      continue
    } else {
      lappend files $line
    }
  }
  close $fh
  return $files
}

set rtl_args [list -top $top -define SYNTHESIS -define ALB_ASAP7_MACROS \
]
foreach p $params { lappend rtl_args -parameter $p }
set threads [expr {[info exists ::env(SYNTH_THREADS)] ? $::env(SYNTH_THREADS) : 8}]
set_thread_count $threads
set_design_rules -same_polarity
set_reset_inputs i_rst_n
# SYNTH_KEEP_REGISTERS keeps every register of the RTL under its own name and
# moves none, so that equivalence finds each one under its RTL name
if {[info exists ::env(SYNTH_KEEP_REGISTERS)] && $::env(SYNTH_KEEP_REGISTERS) ne ""} {
  set_keep_registers
  set_register_policy keep
  set_retiming -off
}
# Windows that are compared in parallel (in-flight keys, write-backs) stay in
# registers; RAMs go through the wrappers, which map them to macros.
set_memory_limit 16384
# Units named in SYNTH_KEEP keep their borders, so cells can be counted by unit
if {[info exists ::env(SYNTH_KEEP)] && $::env(SYNTH_KEEP) ne ""} {
  set_keep_hierarchy -in_place {*}$::env(SYNTH_KEEP)
}
read_rtl {*}$rtl_args {*}[read_list $file_list]
link_design $top
read_sdc $sdc

# SYNTH_STAGES names a folder for the inner stages that guide equivalence
if {[info exists ::env(SYNTH_STAGES)]} {
  synthesize -effort 2 -stages $::env(SYNTH_STAGES)
} else {
  synthesize -effort 2
}

write_netlist -flat -paths $out_dir/$top.v
# With kept units, a second netlist keeps them as modules for gate-level tests
if {[info exists ::env(SYNTH_KEEP)] && $::env(SYNTH_KEEP) ne ""} {
  write_netlist $out_dir/$top.hier.v
}
report_worst_slack -max -digits 0 > $out_dir/slack.rpt
report_tns -max -digits 0 >> $out_dir/slack.rpt
report_checks -path_count 40 -group_path_count 40 -format end > $out_dir/paths.rpt
report_checks -path_count 5 > $out_dir/worst_paths.rpt
report_cell_usage > $out_dir/cells.rpt
report_memories > $out_dir/memories.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt

# Worst path into the cells of each pattern in SYNTH_REPORT_TO
set groups $out_dir/groups.rpt
close [open $groups w]
if {[info exists ::env(SYNTH_REPORT_TO)]} {
  foreach pattern $::env(SYNTH_REPORT_TO) {
    set pins [get_pins -quiet $pattern]
    if {[llength $pins] == 0} {
      set fh [open $groups a]
      puts $fh "$pattern: no pins"
      close $fh
      continue
    }
    report_checks -to $pins -path_count 1 -format end -digits 0 >> $groups
  }
}

# SYNTH_PORT_REPORT names a file for the timing of each port bit: for an
# output what drives it (a register, logic, or an input straight through) and
# its latest arrival after the clock edge, for an input its latest path into
# the unit, setup included. The port delays are set to zero for this report,
# after the netlist is written.
if {[info exists ::env(SYNTH_PORT_REPORT)]} {
  set clock [lindex [all_clocks] 0]
  set clock_period [get_property $clock period]
  set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports i_clk]]
  set_input_delay -clock [get_name $clock] 0 $data_inputs
  set_output_delay -clock [get_name $clock] 0 [all_outputs]
  set fh [open $::env(SYNTH_PORT_REPORT) w]
  puts $fh "direction port driver ps"
  foreach port [all_outputs] {
    set driver register
    foreach start [get_fanin -to $port -startpoints_only] {
      if {[$start is_top_level_port]} {
        set driver input
        break
      }
    }
    if {$driver eq "register"} {
      foreach cell [get_fanin -to $port -only_cells] {
        if {![regexp {^(DFF|INV|BUF|HB)} [get_property $cell ref_name]]} {
          set driver logic
          break
        }
      }
    }
    set slack [get_property $port slack_max]
    set arrival [expr {$slack > 1e29 ? 0 : round($clock_period - $slack)}]
    puts $fh "output [get_full_name $port] $driver $arrival"
  }
  foreach port $data_inputs {
    set slack [get_property $port slack_max]
    set arrival [expr {$slack > 1e29 ? 0 : round($clock_period - $slack)}]
    puts $fh "input [get_full_name $port] - $arrival"
  }
  close $fh
}
