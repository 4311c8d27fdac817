# Synthesis of one top at the slow corner

# Take the top, file list, constraints and output folder
lassign $argv top file_list sdc_file out_dir
set started [clock seconds]

# Expand a file list the way the simulator reads it
proc read_file_list {path} {
  global env include_dirs defines sources
  set fh [open $path r]
  set text [read $fh]
  close $fh
  foreach line [split $text "\n"] {
    set line [string trim [regsub {//.*$} $line {}]]
    if {$line eq ""} continue
    set line [string map [list {${MR_ROOT}} $env(MR_ROOT) {$MR_ROOT} $env(MR_ROOT)] $line]
    if {[regexp {^-f\s+(\S+)} $line -> nested]} {
      read_file_list $nested
    } elseif {[regexp {^\+incdir\+(.+)$} $line -> dir]} {
      lappend include_dirs [string trimright $dir +]
    } elseif {[regexp {^\+define\+(.+)$} $line -> name]} {
      lappend defines [string trimright $name +]
    } else {
      lappend sources $line
    }
  }
}

set include_dirs {}
set defines {}
set sources {}
read_file_list $file_list
puts "synth: $top from [llength $sources] files, defines: $defines"

set_thread_count $env(SYN_THREADS)

# Libraries
foreach lib $env(SYN_LIBS) {
  read_liberty $lib
}
set_dont_use $env(SYN_DONT_USE)
set_design_rules -same_polarity
set_memory_limit $env(SYN_MEM_MAX_BITS)

# Keep every module for the count by unit, with logic still optimised across
# the module borders
set_keep_hierarchy -all -across

# Design
set rtl_args [list -top $top]
foreach dir [lsort -unique $include_dirs] {
  lappend rtl_args -include $dir
}
foreach name [lsort -unique $defines] {
  lappend rtl_args -define $name
}
if {[info exists env(SYN_PARAMS)]} {
  foreach param $env(SYN_PARAMS) {
    lappend rtl_args -parameter $param
  }
}
read_rtl {*}$rtl_args {*}[lsort -unique $sources]
link_design $top
read_sdc $sdc_file

# Build and write, keeping the stages as hints for the equivalence check
if {[info exists env(SYN_STAGES)] && $env(SYN_STAGES) ne ""} {
  synthesize -stages $env(SYN_STAGES)
} else {
  synthesize
}
write_netlist -flat -paths $out_dir/$top.v

# Reports
puts "synth: results"
report_results
puts "synth: area"
report_design_area
puts "synth: worst slack"
report_worst_slack -max
puts "synth: cell usage"
report_cell_usage -flat
puts "synth: worst paths"
report_checks -path_count 10 -format full
puts "synth: estimate"
report_estimate -path_count 4
puts "synth: memories"
report_memories
puts "synth: run time [expr {[clock seconds] - $started}] s"
