# =============================================================================
# synth.tcl : gatesyn synthesis and timing of one top
# =============================================================================

# gatesyn tools/synth.tcl TOP LIST OUT_DIR
# Settings come from the environment, set by tools/synth.mk.
lassign $argv top list_file out_dir

proc setting {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "synth.tcl: $name is not set"
  }
  return $::env($name)
}

set root     [setting SYNTH_ROOT]
set libs     [setting SYNTH_LIBS]
set lefs     [setting SYNTH_LEFS]
set sdc      [setting SYNTH_SDC]
set defines  [setting SYNTH_DEFINES]
set dont_use [setting SYNTH_DONT_USE]
set threads  [setting SYNTH_THREADS]
set aim      [setting SYNTH_AIM]

# Modules left as black boxes, for a part of a unit
set boxes {}
if {[info exists ::env(SYNTH_BOXES)]} {
  set boxes $::env(SYNTH_BOXES)
}

# Top parameters, for a unit that the design instantiates with values of its own
set top_parameters {}
if {[info exists ::env(SYNTH_PARAMETERS)]} {
  set top_parameters $::env(SYNTH_PARAMETERS)
}

# =============================================================================
# File list
# =============================================================================

set includes {}
set sources  {}
set list_fh  [open $list_file r]
foreach line [split [read $list_fh] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  if {[string match "+incdir+*" $line]} {
    foreach dir [split [string range $line 8 end] "+"] {
      if {$dir ne ""} {
        lappend includes [file join $root $dir]
      }
    }
    continue
  }
  if {[string match "-*" $line] || [string match "+*" $line]} {
    error "synth.tcl: option in $list_file not understood: $line"
  }
  lappend sources [file join $root $line]
}
close $list_fh
if {[llength $sources] == 0} {
  error "synth.tcl: no sources in $list_file"
}

# =============================================================================
# Libraries and settings
# =============================================================================

# Cell libraries come first, so the time unit is ps. Macro libraries follow.
read_liberty $libs
read_lef $lefs
set_dont_use $dont_use

set_thread_count $threads
set_reset_inputs rst_ni

# Flip-flops take the RTL value on D, never its complement, so the
# complement state copies hold what the RTL writes into them.
set_design_rules -same_polarity

set read_args [list -top $top]
foreach dir $includes {
  lappend read_args -include $dir
}
foreach define $defines {
  lappend read_args -define $define
}
foreach box $boxes {
  lappend read_args -blackbox $box
}
foreach parameter $top_parameters {
  lappend read_args -parameter $parameter
}
read_rtl {*}$read_args $sources

read_sdc $sdc

# Build for a share of the period and keep the rest as margin. Left at the
# whole period, the build spends every spare picosecond on area up to its own
# layout estimate, and an endpoint behind a wide net, which the ideal-clock
# check times unbuffered, then lands below zero in one netlist and not in the
# next. Every report still times the full period of the SDC.
set_layout_estimate -figures [list aim $aim]

# =============================================================================
# Synthesis
# =============================================================================

synthesize

# =============================================================================
# Reports
# =============================================================================

report_results                                          > $out_dir/results.txt
report_estimate -path_count 4                           > $out_dir/estimate.txt
report_checks -path_count 1 -digits 1                   > $out_dir/worst_path.txt
report_checks -path_count 200 -slack_max 0 -digits 1    > $out_dir/failing_paths.txt
report_checks -path_count 10000 -slack_max 0 -format end -digits 1 > $out_dir/failing_ends.txt
report_checks -path_count 20000 -slack_max 100 -format end -digits 1 > $out_dir/near_ends.txt
report_cell_usage -flat                                 > $out_dir/cells.txt
report_memories                                         > $out_dir/memories.txt
report_self_check                                       > $out_dir/self_check.txt

# Counts for the summary
set count_fh [open $out_dir/counts.txt w]
puts $count_fh "latches [llength [all_registers -level_sensitive -cells]]"
puts $count_fh "macros [llength [get_cells -quiet -filter is_macro==true *]]"
close $count_fh

write_register_record $out_dir/registers.tsv
write_netlist $out_dir/$top.v

# The layout's netlist reader takes no parameters on an instance, so they go
# from the black boxes, which the layout places as the block laid out from
# the module's defaults. The parameters are kept in boxes.txt for the summary.
if {[llength $boxes] > 0} {
  set net_fh [open $out_dir/$top.v r]
  set netlist [read $net_fh]
  close $net_fh
  set box_fh [open $out_dir/boxes.txt w]
  foreach box $boxes {
    set pattern "\\m$box #\\(((?:\[^()\]|\\(\[^()\]*\\))*)\\)"
    foreach {match parameters} [regexp -all -inline $pattern $netlist] {
      puts $box_fh "$box $parameters"
    }
    regsub -all $pattern $netlist $box netlist
  }
  close $box_fh
  set net_fh [open $out_dir/$top.v w]
  puts -nonewline $net_fh $netlist
  close $net_fh
}
