# Synthesis of one top at the ASAP7 slow corner
# Words: top, file list, SDC, output folder, reset inputs (one word, may be
# empty), then modules kept as hierarchy

if {[llength $argv] < 5} {
  error "usage: gatesyn tools/synth.tcl TOP FILE_LIST SDC OUT_DIR RESET_INPUTS \[KEEP_MODULE ..\]"
}
lassign $argv top file_list sdc_file out_dir reset_inputs
set keep_modules [lrange $argv 5 end]

proc fail {message} {
  puts stderr "synth: $message"
  exit 1
}

# Libraries
# RVT only, as the stock platform uses it, and the macros last because the
# first file sets the time unit (the fakeram and fakeregfile Liberty files are
# in ns). The register file serves the persist-ordering controller's data
# buffer, the RAM the TLB's page ways; a design without one reads it unused.
if {![info exists env(FLOW_HOME)] || $env(FLOW_HOME) eq ""} {
  fail "FLOW_HOME is not set, so the ASAP7 libraries cannot be found"
}
set lib_dir $env(FLOW_HOME)/platforms/asap7/lib/NLDM
set cell_libs {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
}
set macro_libs {
  fakeram_256x128.lib
  fakeregfile_64x64.lib
}
foreach name [concat $cell_libs $macro_libs] {
  if {![file readable $lib_dir/$name]} {
    fail "missing library $lib_dir/$name"
  }
}
foreach name [concat $cell_libs $macro_libs] {
  read_liberty $lib_dir/$name
}

# The platform's don't-use list without ICG*, because the clock gate wrapper
# instantiates ICGx1 and synthesis adds more on enabled banks
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF*}

# Sources
foreach path [list $file_list $sdc_file] {
  if {![file readable $path]} {
    fail "missing input $path"
  }
}
set sources {}
set list_channel [open $file_list r]
foreach line [split [read $list_channel] "\n"] {
  regsub {//.*$|#.*$} $line {} line
  set line [string trim $line]
  if {$line eq ""} {
    continue
  }
  if {[string index $line 0] eq "+" || [string index $line 0] eq "-"} {
    fail "$file_list: option $line is not handled here"
  }
  if {![file readable $line]} {
    fail "$file_list: missing source $line"
  }
  lappend sources $line
}
close $list_channel
# Named resets
# A synchronizer whose flops take assertion on the clock hides its input from
# gatesyn's own search for resets, which then keeps registers for power-up
# values that no reset sets. Every block is reset before use, so the Makefile
# names its reset inputs.
if {[llength $reset_inputs] > 0} {
  set_reset_inputs {*}$reset_inputs
}
read_rtl -top $top -define CPT_ASAP7 {*}$sources

if {[llength $keep_modules] > 0} {
  set_keep_hierarchy {*}$keep_modules
}

# Build rules
set_design_rules -same_polarity
set_clock_gating
set_thread_count 8

read_sdc $sdc_file
synthesize -effort high
write_hints $out_dir/hints

# Reports
report_results > $out_dir/results.txt
report_estimate -path_count 2 > $out_dir/estimate.txt
report_cell_usage > $out_dir/cells.txt
report_checks -path_count 1000000 -format end > $out_dir/endpoints.txt
report_checks -path_count 20 > $out_dir/paths.txt

# Counts for the summary, cross-checked against the cell report
set all_cells [get_cells *]
set macro_count 0
foreach cell $all_cells {
  if {[get_property $cell is_macro]} {
    incr macro_count
  }
}
set summary [open $out_dir/summary.txt w]
puts $summary "top $top"
puts $summary "cells [llength $all_cells]"
puts $summary "macros $macro_count"
set flop_count 0
foreach cell [all_registers -edge_triggered -cells] {
  if {![get_property $cell is_macro]} {
    incr flop_count
  }
}
puts $summary "flops $flop_count"
puts $summary "worst_slack [worst_slack -max]"
close $summary

write_netlist $out_dir/netlist.v
