# Final figures at each corner, and the routed share of the signal nets

set report_file [file join $::env(REPORTS_DIR) 6_corners.rpt]
set channel [open $report_file w]

foreach corner $::env(CORNERS) {
  foreach {check minmax} {setup max hold min} {
    set slack [worst_slack -$minmax -corner $corner]
    set path [lindex [find_timing_paths -corner $corner -path_delay $minmax -group_path_count 1 -sort_by_slack] 0]
    set start -
    set end -
    if {$path ne {}} {
      set start [get_full_name [get_property $path startpoint]]
      set end [get_full_name [get_property $path endpoint]]
    }
    puts $channel [format "slack %s %s %.1f %s %s" $check $corner $slack $start $end]
  }
}

# A signal net with two or more pins must carry a wire after routing.
set signal_nets 0
set routed_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] ne "NULL"} {
    incr routed_nets
  }
}
puts $channel "nets $routed_nets $signal_nets"
close $channel
