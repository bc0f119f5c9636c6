# Synthesis of one top at the slow ASAP7 corner

proc usage {} {
  puts stderr "usage: gatesyn tools/synth.tcl top TOP out DIR sdc FILE threads N memory_bits N mock 0|1 keep MODULE,..|- macros MACROS.f params {NAME=VALUE ..} lists {LIST.f ..}"
  exit 2
}

# Options as name and value pairs
set options [dict create threads 1 memory_bits 4096 mock 0 keep - params {}]
if {[llength $argv] % 2 != 0} {
  usage
}
set options [dict merge $options $argv]
foreach name {top out sdc macros lists} {
  if {![dict exists $options $name]} {
    usage
  }
}
set top [dict get $options top]
set out_dir [dict get $options out]
set sdc_file [dict get $options sdc]
set threads [dict get $options threads]
set memory_bits [dict get $options memory_bits]
set keep [dict get $options keep]
set macro_list [dict get $options macros]
set lists [dict get $options lists]

# Expand a file list, paths relative to the repository root
proc list_files {list_file} {
  set files {}
  set channel [open $list_file r]
  foreach line [split [read $channel] "\n"] {
    set line [string trim [regsub {//.*$|#.*$} $line ""]]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^-[fF]\s+(\S+)$} $line -> nested]} {
      lappend files {*}[list_files $nested]
    } else {
      lappend files $line
    }
  }
  close $channel
  return $files
}

# Standard cells, RVT only, then the macros from their Liberty files
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set cell_libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
set macro_names {}
foreach model [list_files $macro_list] {
  set name [file rootname [file tail $model]]
  if {[string match fakeram* $name] || [string match fakeregfile* $name]} {
    lappend macro_names $name
  }
}
set macro_libs {}
foreach name $macro_names {
  lappend macro_libs $lib_dir/$name.lib
}

set_thread_count $threads
file mkdir $out_dir
puts "synth $top: reading [llength $cell_libs] cell and [llength $macro_libs] macro libraries"
read_liberty {*}$cell_libs {*}$macro_libs

# Cells the layout flow does not place
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Largest array built from registers; a mock run cuts larger ones to one word
if {[dict get $options mock]} {
  puts "synth $top: arrays over $memory_bits bits are cut to one word, so the netlist is for timing only"
  set_memory_limit -mock $memory_bits
} else {
  set_memory_limit $memory_bits
}

# Modules built once for all their places, to bound memory
if {$keep ne "-"} {
  set_keep_hierarchy -ports {*}[split $keep ,]
}

# Registers keep the polarity of the RTL for equivalence checks
set_design_rules -same_polarity

# Design, with the macro models left out so the Liberty cells stand
set sources {}
foreach list_file $lists {
  lappend sources {*}[list_files $list_file]
}
puts "synth $top: reading [llength $sources] source files"

# Top parameters, for a block laid out at a reduced size
set parameter_options {}
foreach parameter [dict get $options params] {
  puts "synth $top: parameter $parameter"
  lappend parameter_options -parameter $parameter
}
read_rtl -top $top {*}$parameter_options {*}$sources
read_sdc $sdc_file

puts "synth $top: synthesizing with $threads threads"
synthesize -stages $out_dir/stages

# Reports
puts "synth $top: writing reports to $out_dir"
report_results
report_memories
report_cell_usage
report_estimate -path_count 4
report_checks -path_count 1 -digits 1
report_checks -slack_max 0 -group_path_count 200 -format end -digits 1
write_netlist $out_dir/$top.v
