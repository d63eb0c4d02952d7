# Synthesis of one block on the ASAP7 slow corner.
# Words: top, file list, SDC, output folder, then NAME=VALUE parameters.
lassign $argv top file_list sdc out_dir
set params [lrange $argv 4 end]
file mkdir $out_dir

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set libs [concat \
  [glob $lib_dir/asap7sc7p5t_*_RVT_SS_nldm_*.lib*] \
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
set_thread_count 8
set_design_rules -same_polarity
set_reset_inputs i_rst_n
# Windows that are compared in parallel (in-flight keys, write-backs) stay in
# registers; RAMs go through the wrappers, which map them to macros.
set_memory_limit 16384
read_rtl {*}$rtl_args {*}[read_list $file_list]
link_design $top
read_sdc $sdc

synthesize -effort 2

write_netlist $out_dir/$top.v
report_worst_slack -max -digits 0 > $out_dir/slack.rpt
report_tns -max -digits 0 >> $out_dir/slack.rpt
report_checks -path_count 40 -group_path_count 40 -format end > $out_dir/paths.rpt
report_checks -path_count 5 > $out_dir/worst_paths.rpt
report_cell_usage > $out_dir/cells.rpt
report_memories > $out_dir/memories.rpt
