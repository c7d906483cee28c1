# gatesyn script: tools/synth.tcl TOP FILE_LIST OUT_DIR SDC [THREADS] [-define NAME=VALUE].. [-parameter NAME=VALUE]..
#   [-keep MODULE].. [-proof]
# A FILE_LIST ending in .sv is read as the one source.
lassign $argv top file_list out_dir sdc_file threads
if {$threads eq ""} {
  set threads 8
}
set defines {}
set parameters {}
set kept {}
set proof 0
set options [lrange $argv 5 end]
while {[llength $options]} {
  set options [lassign $options option]
  switch -- $option {
    -define {
      set options [lassign $options value]
      lappend defines $value
    }
    -parameter {
      set options [lassign $options value]
      lappend parameters $value
    }
    -keep {
      set options [lassign $options value]
      lappend kept $value
    }
    -proof {
      set proof 1
    }
    default {
      error "synth.tcl: unknown option $option"
    }
  }
}
file mkdir $out_dir

# LIBRARIES
# Standard cells come first because the first Liberty file sets the time unit.
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
foreach model [lsort [glob rtl/macros/fake*.sv]] {
  lappend libs $lib_dir/[file rootname [file tail $model]].lib
}
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $libs

# SOURCES
# Bound checkers and macro models are left out, so every macro stays a Liberty cell.
set sources {}
set includes {}
proc read_list {file_list} {
  global sources includes
  set handle [open $file_list]
  set words {}
  foreach line [split [read $handle] "\n"] {
    regsub {//.*$|#.*$} $line {} line
    lappend words {*}$line
  }
  close $handle
  set nested 0
  foreach word $words {
    if {$nested} {
      read_list $word
      set nested 0
    } elseif {$word eq "-f"} {
      set nested 1
    } elseif {[string match +incdir+* $word]} {
      foreach dir [lrange [split $word +] 2 end] {
        if {$dir ne ""} {
          lappend includes $dir
        }
      }
    } elseif {![string match rtl/macros/* $word] && ![string match rtl/checkers/* $word]} {
      lappend sources $word
    }
  }
}
if {[string match *.sv $file_list]} {
  lappend sources $file_list
} else {
  read_list $file_list
}

set read_options [list -top $top]
foreach dir $includes {
  lappend read_options -include $dir
}
foreach define $defines {
  lappend read_options -define $define
}
foreach parameter $parameters {
  lappend read_options -parameter $parameter
}
read_rtl {*}$read_options {*}$sources

# Kept modules keep the ports of the source and are built in place, with the times of the whole design,
# so that each can be proved against its own source.
if {[llength $kept]} {
  set_keep_hierarchy -in_place {*}$kept
}
set_thread_count $threads

# A netlist for the equivalence checker keeps every register in the polarity of the source.
if {$proof} {
  set_design_rules -same_polarity
}

# CONSTRAINTS
read_sdc $sdc_file
set reset [get_ports -quiet rst_n]
if {[llength $reset]} {
  set_false_path -from $reset
}

# BUILD
# A netlist for the equivalence checker comes with the inner stages and the word-level reference.
if {$proof} {
  synthesize -goal balanced -stages $out_dir/stages
  write_reference -findings $out_dir/$top.ref.findings $out_dir/$top.ref.v
} else {
  synthesize -goal balanced
}
write_verilog $out_dir/$top.v

# REPORTS
set slack [worst_slack -max]
set handle [open $out_dir/summary.txt w]
puts $handle "top $top"
puts $handle "worst_setup_slack_ps $slack"
puts $handle "cells [llength [get_cells -hierarchical *]]"
puts $handle "macros [llength [get_cells -hierarchical -filter {ref_name =~ fake*} *]]"
close $handle
report_results
report_checks -path_count 5 -format full
report_cell_usage
report_design_area
