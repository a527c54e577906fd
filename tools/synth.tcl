
proc setting {name {default ""}} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  if {$default eq ""} {
    error "synth.tcl: $name is not set"
  }
  return $default
}

set top [setting SYNTH_TOP]
set out_dir [setting SYNTH_OUT]
set sdc_file [setting SYNTH_SDC]
set threads [setting SYNTH_THREADS 4]
set platform_dir [setting PLATFORM_DIR $::env(FLOW_HOME)/platforms/asap7]
file mkdir $out_dir

# LIBRARIES
# Slow corner, RVT only. The standard cells go first because the first file
# sets the time unit (ps), and the register files are in ns.
set lib_dir $platform_dir/lib/NLDM
set cell_libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
set macro_names {fakeregfile_32x46 fakeregfile_64x64}
set macro_libs {}
set macro_lefs {}
foreach macro $macro_names {
  lappend macro_libs $lib_dir/$macro.lib
  lappend macro_lefs $platform_dir/lef/$macro.lef
}
read_liberty {*}$cell_libs {*}$macro_libs

read_lef $platform_dir/lef/asap7_tech_1x_201209.lef \
  $platform_dir/lef/asap7sc7p5t_28_R_1x_220121a.lef {*}$macro_lefs
flow_source $platform_dir/setRC.tcl

# CELL CHOICE
# Same dont-use list as the platform, so the router sees no cell it would refuse.
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L} -per_port
set_port_buffer BUFx2_ASAP7_75t_R

# Buffer nets to register-file data pins here. Left to the layout, one write
# data bit drives a 32-bank column unbuffered and the report shows a 2.4 ns slew.
# Aim at 92 % of the period. At the full period the engine's forwarded lane and
# the tracker chain paths came out 100 to 190 ps short, while the estimate met.
set_layout_estimate -figures {pin_trees 4 aim 0.92}

set_thread_count $threads

# SOURCES
# A file list gives sources and include folders, with paths from the current
# folder as for -f. A unit is read from its own file, and the modules it
# instantiates come from the RTL folder.
set sources {}
set includes {}
if {[info exists ::env(SYNTH_FILE_LIST)] && $::env(SYNTH_FILE_LIST) ne ""} {
  set channel [open $::env(SYNTH_FILE_LIST) r]
  foreach line [split [read $channel] "\n"] {
    set word [string trim $line]
    if {$word eq "" || [string match "#*" $word] || [string match "//*" $word]} {
      continue
    }
    if {[string match "+incdir+*" $word]} {
      foreach folder [split [string range $word 8 end] +] {
        if {$folder ne ""} {
          lappend includes $folder
        }
      }
    } else {
      lappend sources $word
    }
  }
  close $channel
}
foreach word [split [setting SYNTH_SOURCES " "]] {
  if {$word ne ""} {
    lappend sources $word
  }
}
set rtl_dir [setting SYNTH_RTL_DIR rtl]
lappend includes $rtl_dir

set read_options [list -top $top -library_dir $rtl_dir -language 1364-2005 -ignore_assertions]
foreach folder [lsort -unique $includes] {
  lappend read_options -include $folder
}
foreach assignment [split [setting SYNTH_PARAMS " "]] {
  if {$assignment ne ""} {
    lappend read_options -parameter $assignment
  }
}
read_rtl {*}$read_options {*}$sources

# RULES
# Registers keep their polarity so that an equivalence check can pair them.
set_design_rules -same_polarity -no_loops
set_reset_inputs rst

# CONSTRAINTS
read_sdc $sdc_file

# SYNTHESIS
# The inner stages guide the equivalence check and leave the netlist as it is.
set synth_options [list -effort [setting SYNTH_EFFORT medium]]
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  lappend synth_options -stages $::env(SYNTH_STAGES)
}
set start [clock seconds]
synthesize {*}$synth_options
set elapsed [expr {[clock seconds] - $start}]

# REPORTS
write_netlist $out_dir/$top.v
report_results > $out_dir/results.txt
report_design_area > $out_dir/area.txt
report_cell_usage > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
report_estimate > $out_dir/estimate.txt
report_checks -path_count 20 -format end > $out_dir/endpoints.txt
report_checks -path_count 5 > $out_dir/paths.txt
report_checks -path_count 2000 -format end > $out_dir/near.txt
report_checks -path_count 100000 -slack_max 0 -format end > $out_dir/violations.txt
report_worst_slack > $out_dir/worst_slack.txt
report_tns > $out_dir/tns.txt
report_check_types > $out_dir/design_rules.txt

# SUMMARY
proc first_line {path pattern} {
  set channel [open $path r]
  set found ""
  foreach line [split [read $channel] "\n"] {
    if {[regexp $pattern $line]} {
      set found $line
      break
    }
  }
  close $channel
  return $found
}

set results_text [open $out_dir/results.txt r]
set results [read $results_text]
close $results_text
regexp -line {^cells (\S+)} $results -> cell_count
regexp -line {^registers (\S+)} $results -> register_count
regexp -line {^area (\S+)} $results -> cell_area
regexp -line {^cpu (\S+)} $results -> cpu_seconds
regexp -line {^peak memory (.+)$} $results -> peak_memory

# Two figures: the timing of the netlist with ideal clocks and wires by fan-out,
# and the estimate of the layout that synthesis builds for. They can differ in
# sign, so the clock counts as met only when both are.
set slack [worst_slack]
set worst_end [first_line $out_dir/endpoints.txt {^Endpoint }]
set endpoint ""
set startpoint ""
regexp {^Endpoint (\S+), slack \S+, from (\S+)} $worst_end -> endpoint startpoint

set estimate_slack 1e30
set estimate_start ""
set estimate_end ""
set channel [open $out_dir/estimate.txt r]
foreach line [split [read $channel] "\n"] {
  if {[regexp {^Path from (\S+) to (\S+):.* slack (\S+)$} $line -> from to value]} {
    if {$value < $estimate_slack} {
      set estimate_slack $value
      set estimate_start $from
      set estimate_end $to
    }
  }
}
close $channel

set violation_count 0
set channel [open $out_dir/violations.txt r]
foreach line [split [read $channel] "\n"] {
  if {[string match "Endpoint *" $line]} {
    incr violation_count
  }
}
close $channel

set macro_count 0
foreach cell [get_cells *] {
  if {[get_property $cell is_macro]} {
    incr macro_count
  }
}

set summary [open $out_dir/summary.txt w]
puts $summary "top $top"
puts $summary "parameters [setting SYNTH_PARAMS default]"
puts $summary "cells $cell_count"
puts $summary "registers $register_count"
puts $summary "macros $macro_count"
puts $summary "area_um2 $cell_area"
puts $summary [format "worst_slack_ps %.1f" $slack]
puts $summary "worst_startpoint $startpoint"
puts $summary "worst_endpoint $endpoint"
puts $summary "violating_endpoints $violation_count"
puts $summary [format "total_negative_slack_ps %.1f" [total_negative_slack]]
puts $summary [format "estimate_slack_ps %.1f" $estimate_slack]
puts $summary "estimate_startpoint $estimate_start"
puts $summary "estimate_endpoint $estimate_end"
puts $summary "synthesis_wall_s $elapsed"
puts $summary "synthesis_cpu_s $cpu_seconds"
puts $summary "peak_memory $peak_memory"
set met [expr {$slack >= 0 && $estimate_slack >= 0}]
puts $summary "timing [expr {$met ? {met} : {missed}}]"
close $summary
