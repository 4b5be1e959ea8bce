# gatesyn script: one top at the constraints' clock, slow corner
#   gatesyn tools/synth.tcl TOP FILE_LIST SDC OUT_DIR THREADS LIBERTY...
# Standard-cell libraries come first, macros last, because the first file
# sets the time unit.

lassign $argv top file_list sdc out_dir threads
set libraries [lrange $argv 5 end]

# File list: +incdir+, +define+, -f and sources
proc read_file_list {path includes_var defines_var sources_var} {
  upvar $includes_var includes $defines_var defines $sources_var sources
  set channel [open $path]
  set text [read $channel]
  close $channel
  foreach line [split $text "\n"] {
    set word [string trim $line]
    if {$word eq "" || [string match "//*" $word] || [string match "#*" $word]} {
      continue
    }
    if {[regexp {^\+incdir\+(.+)$} $word -> dir]} {
      lappend includes {*}[split [string trimright $dir +] +]
    } elseif {[regexp {^\+define\+(.+)$} $word -> names]} {
      lappend defines {*}[split [string trimright $names +] +]
    } elseif {[regexp {^-f\s+(\S+)$} $word -> nested]} {
      read_file_list $nested includes defines sources
    } else {
      lappend sources $word
    }
  }
}

set includes {}
set defines {}
set sources {}
read_file_list $file_list includes defines sources

set_thread_count $threads
foreach library $libraries {
  read_liberty $library
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

set options [list -top $top]
foreach dir $includes {
  lappend options -include $dir
}
foreach name $defines {
  lappend options -define $name
}
read_rtl {*}$options {*}$sources

# Registers keep their polarity so that the equivalence check can pair them
set_design_rules -same_polarity
read_sdc $sdc

# A margin file tightens setup for the build only. Its uncertainty is
# dropped again before the reports and the constraints are read once more,
# so that their path bounds count again over the margin file's shorter ones
# (of two alike, the later counts).
set margin_sdc ""
if {[info exists ::env(SYNTH_MARGIN_SDC)]} {
  set margin_sdc $::env(SYNTH_MARGIN_SDC)
}
if {$margin_sdc ne ""} {
  read_sdc $margin_sdc
}

# Inner stages guide the equivalence check of the layout
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  synthesize -stages $::env(SYNTH_STAGES)
} else {
  synthesize
}

if {$margin_sdc ne ""} {
  unset_clock_uncertainty -setup [all_clocks]
  read_sdc $sdc
}

file mkdir $out_dir
report_results > $out_dir/results.rpt
report_checks -path_count 20 > $out_dir/timing.rpt
report_checks -path_count 50000 -format end > $out_dir/endpoints.rpt
report_wns > $out_dir/wns.rpt
report_tns > $out_dir/tns.rpt
report_cell_usage > $out_dir/cells.rpt
write_netlist $out_dir/netlist.v
