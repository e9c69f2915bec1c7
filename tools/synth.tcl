# gatesyn script for one design: gatesyn tools/synth.tcl KEY VALUE ..

array set option {
  top {}
  out {}
  sdc {}
  libs {}
  lists {}
  params {}
  dont_use {}
  lefs {}
  stages {}
  reference {}
  threads 1
  paths 10
  effort medium
  tree_at_ports 1
}
foreach {key value} $argv {
  if {![info exists option($key)]} {
    error "unknown key $key"
  }
  set option($key) $value
}
foreach key {top out sdc libs lists} {
  if {$option($key) eq {}} {
    error "no value for $key"
  }
}

# file lists as the simulators read them
proc read_list {list_file sources_var includes_var} {
  upvar $sources_var sources
  upvar $includes_var includes
  set channel [open $list_file r]
  set words [regsub -all {//[^\n]*} [read $channel] {}]
  close $channel
  foreach word $words {
    if {[string match +incdir+* $word]} {
      foreach dir [lrange [split $word +] 2 end] {
        if {$dir ne {}} {
          lappend includes $dir
        }
      }
    } elseif {$word eq "-f"} {
      set nested 1
    } elseif {[info exists nested]} {
      unset nested
      read_list $word sources includes
    } else {
      lappend sources $word
    }
  }
}

set sources {}
set includes {}
foreach list_file $option(lists) {
  read_list $list_file sources includes
}

# libraries, standard cells first for the time unit
read_liberty {*}$option(libs)
if {$option(lefs) ne {}} {
  read_lef {*}$option(lefs)
}
if {$option(dont_use) ne {}} {
  set_dont_use $option(dont_use)
}
set_thread_count $option(threads)

# Data-pin trees are buffered here rather than left to layout, so that the
# reported paths carry the load of wide enables and write data. A unit of
# nd_top times its ports from the clock at one of its own registers, so the
# estimate puts no clock tree between its ports and its registers.
set figures {pin_trees 4}
if {!$option(tree_at_ports)} {
  lappend figures latency 0
}
set_layout_estimate -figures $figures

# Every register keeps the polarity of the RTL, so that the equivalence
# check can pair the registers of the netlist with those of the source.
set_design_rules -same_polarity
set_reset_inputs rst_n

# design
set rtl_options [list -top $option(top)]
foreach dir [lsort -unique $includes] {
  lappend rtl_options -include $dir
}
foreach param $option(params) {
  lappend rtl_options -parameter $param
}
read_rtl {*}$rtl_options {*}$sources
read_sdc $option(sdc)

set synth_options [list -effort $option(effort)]
if {$option(stages) ne {}} {
  lappend synth_options -stages $option(stages)
}
synthesize {*}$synth_options

# reports
file mkdir $option(out)
set base [file join $option(out) $option(top)]
write_netlist $base.v
if {$option(reference) ne {}} {
  write_reference -findings $option(reference).findings $option(reference)
}
report_results > $base.results.txt
report_estimate -path_count 4 > $base.estimate.txt
report_cell_usage > $base.cells.txt
report_checks -path_count $option(paths) > $base.paths.txt
report_checks -path_count [expr {10 * $option(paths)}] -format end > $base.ends.txt

# paths from an input straight to an output
report_checks -from [all_inputs -no_clocks] -to [all_outputs] -path_count 10000 -format end > $base.through.txt

proc read_file {name} {
  set channel [open $name r]
  set text [read $channel]
  close $channel
  return $text
}

# q[3] for the pin q[3]$_DFFE_PN0P_/D of a flip-flop
proc register_name {pin} {
  regsub {\$_[A-Za-z0-9_]+_/[A-Z]+$} $pin {} name
  return $name
}

set summary {}
set results [read_file $base.results.txt]
if {[regexp -line {^cells (\d+)} $results -> cells]} {
  lappend summary "cells $cells"
}
if {[regexp -line {^area ([0-9.]+)} $results -> area]} {
  lappend summary "area $area"
}

# The worst path of the layout estimate is the headline, because it counts
# the clock tree and the buffers that layout puts on wide nets. The netlist
# under ideal clocks, with those nets unbuffered, is given beside it.
set worst {}
foreach {line start end slack} [regexp -all -inline -line \
    {^Path from (\S+) to (\S+): .*slack (-?[0-9.]+)$} [read_file $base.estimate.txt]] {
  if {$worst eq {} || $slack < [lindex $worst 0]} {
    set worst [list $slack $start $end]
  }
}
if {$worst ne {}} {
  lassign $worst slack start end
  lappend summary [format "slack %.1f" $slack]
  lappend summary "startpoint [register_name $start]"
  lappend summary "endpoint [register_name $end]"
}
set netlist_slack [worst_slack -max]
if {$netlist_slack < 1e29} {
  lappend summary [format "netlist_slack %.1f" $netlist_slack]
}

set channel [open $base.summary.txt w]
puts $channel [join $summary \n]
close $channel
