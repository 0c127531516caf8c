# Clock crossings of the timed design, sourced by syn/sta_synth.tcl and syn/sta_final.tcl. For
# every ordered pair of clocks of two different families (each clock its own family but the
# reset controller's target clocks tgt_clk_<r>, one family), at each corner given and for each
# check given (setup: max paths, recovery included where enabled; hold: min paths, removal
# included where enabled), every endpoint's worst path launched by the first clock and captured
# by the second: how many, the worst slack, and how many of them are not bounded by a maximum
# (or minimum) delay of the constraints. One line per pair, corner and check:
#   crossing <check> <corner> <from> <to> <paths> <worst slack ps | none> <not bounded>
# The constraints bound every such setup path with a datapath-only maximum delay and cut every
# such hold path (false path on hold), so a setup path that is not a path delay, or any hold path
# at all, is reported and fails the summary (syn/flow_report.py).
proc arp_clock_family {name} {
  if {[regexp {^tgt_clk_[0-9]+$} $name]} { return tgt_clk }
  return $name
}

proc arp_crossings {file corners checks} {
  set f [open $file w]
  set clks {}
  foreach c [all_clocks] { lappend clks [get_name $c] }
  foreach corner $corners {
    foreach check $checks {
      set delay [expr {$check eq "setup" ? "max" : "min"}]
      foreach a $clks {
        foreach b $clks {
          if {[arp_clock_family $a] eq [arp_clock_family $b]} { continue }
          set ends [find_timing_paths -path_delay $delay -corner $corner \
                      -from [get_clocks $a] -to [get_clocks $b] \
                      -group_path_count 100000000 -endpoint_path_count 1 \
                      -unique_paths_to_endpoint]
          set n 0
          set other 0
          set wns {}
          foreach pe $ends {
            incr n
            if {![$pe is_path_delay]} { incr other }
            set s [$pe slack]
            if {$wns eq {} || $s < $wns} { set wns $s }
          }
          set w [expr {$wns eq {} ? "none" : [format "%.1f" [expr {$wns * 1e12}]]}]
          puts $f [format "crossing %s %s %s %s %d %s %d" $check $corner $a $b $n $w $other]
        }
      }
    }
  }
  close $f
}

# The timing exceptions that can cut a path, as the timer holds them (written back with write_sdc,
# continuation lines joined): one line per set_false_path, set_clock_groups or
# set_multicycle_path command with its options (words starting with a dash):
#   exception <command> <options>
# The constraints use false paths on hold only; the summary fails on any other such command, as
# it would cut the setup check of a crossing that the maximum delays must bound.
proc arp_exceptions {file tmp} {
  write_sdc -no_timestamp $tmp
  set in [open $tmp r]
  set text [read $in]
  close $in
  file delete -force $tmp
  regsub -all {\\\n} $text { } text
  set f [open $file w]
  foreach line [split $text "\n"] {
    set line [string trim $line]
    set cmds {set_false_path|set_clock_groups|set_multicycle_path}
    if {![regexp "^($cmds)\\M(.*)\$" $line all cmd rest]} { continue }
    set opts {}
    foreach w [regexp -all -inline {(?:^|\s)-[a-z_]+} $rest] { lappend opts [string trim $w] }
    puts $f [string trim "exception $cmd [join $opts { }]"]
  }
  close $f
}
