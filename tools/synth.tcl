# gatesyn script: one build at full size, with its netlist, timing and area reports
#
#   gatesyn tools/synth.tcl top T list F.f sdc F out DIR [threads N] [reset PORT]
#           [stages DIR] [period PS] [registers free|keep] [source F].. [define NAME]..
#           [keep MODULE].. [lib F].. [dont_use PATTERN]..

set settings [dict create threads 8 reset rst_n registers free source {} define {} keep {} lib {} \
  dont_use {}]
foreach {name value} $argv {
  switch -- $name {
    top - list - sdc - out - threads - reset - stages - period - registers {
      dict set settings $name $value
    }
    source - define - keep - lib - dont_use {
      dict lappend settings $name $value
    }
    default {
      error "synth.tcl: unknown argument '$name'"
    }
  }
}
foreach name {top list sdc out} {
  if {![dict exists $settings $name]} {
    error "synth.tcl: missing argument '$name'"
  }
}
if {[llength [dict get $settings lib]] == 0} {
  error "synth.tcl: no Liberty file given"
}
set top [dict get $settings top]
set out [dict get $settings out]
file mkdir $out

# File list: include folders and sources, one a line
set includes {}
set sources {}
set list_file [open [dict get $settings list]]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
    continue
  }
  if {[string match "+incdir+*" $line]} {
    foreach folder [split [string range $line 8 end] "+"] {
      if {$folder ne ""} {
        lappend includes $folder
      }
    }
  } elseif {[string match "-*" $line] || [string match "+*" $line]} {
    error "synth.tcl: option in file list not handled: $line"
  } else {
    lappend sources $line
  }
}
close $list_file
set sources [concat $sources [dict get $settings source]]

# Libraries: standard cells first, since the first sets the units
set_thread_count [dict get $settings threads]
foreach library [dict get $settings lib] {
  read_liberty $library
}
if {[llength [dict get $settings dont_use]] > 0} {
  set_dont_use [dict get $settings dont_use]
}

# Design
set rtl_options [list -top $top]
foreach folder $includes {
  lappend rtl_options -include $folder
}
foreach name [dict get $settings define] {
  lappend rtl_options -define $name
}
# With registers keep, registers that equal others stay, so that copies
# written in the RTL to share out a heavy load are not joined again.
switch -- [dict get $settings registers] {
  free {}
  keep {
    set_keep_registers
  }
  default {
    error "synth.tcl: registers is free or keep"
  }
}
read_rtl {*}$rtl_options {*}$sources
if {[llength [dict get $settings keep]] > 0} {
  set_keep_hierarchy {*}[dict get $settings keep]
}
set_reset_inputs [dict get $settings reset]

# Registers hold the RTL's value, never its complement, for the equivalence check
set_design_rules -same_polarity
read_sdc [dict get $settings sdc]

# Buffer trees on wide nets are built here rather than left to layout, so
# that the timing report holds their delay.
set figures [list pin_trees 4]

# A period given here is what the cells are built for, as a share of the SDC's
# clock (the aim), so that the tool does not spend the time left over on area.
# The SDC's clock and port delays stay, and the timing report times against
# them. The layout estimate counts its slack against the aim, which leaves the
# difference of the two periods unused.
if {[dict exists $settings period]} {
  set clocks [all_clocks]
  if {[llength $clocks] != 1} {
    error "synth.tcl: a period needs exactly one clock in the SDC"
  }
  set clock_period [get_property [lindex $clocks 0] period]
  set build_period [dict get $settings period]
  if {$build_period <= 0 || $build_period > $clock_period} {
    error "synth.tcl: period $build_period is not within the clock's $clock_period"
  }
  lappend figures aim [expr {double($build_period) / $clock_period}]
  puts "synth.tcl: built for $build_period of the clock's $clock_period"
}
set_layout_estimate -figures $figures

# The inner stages guide the equivalence checker
if {[dict exists $settings stages]} {
  synthesize -stages [dict get $settings stages]
} else {
  synthesize
}

# Results
write_netlist $out/$top.v
report_checks -path_count 50 > $out/timing.rpt
report_checks -slack_max 0 -path_count 100000 > $out/violators.rpt
report_worst_slack >> $out/timing.rpt
report_tns >> $out/timing.rpt
report_cell_usage > $out/area.rpt
report_design_area >> $out/area.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_results > $out/results.rpt
