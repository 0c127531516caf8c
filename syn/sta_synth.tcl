# Timing of the synthesized netlist before placement (make synth), run by the OpenROAD flow's
# "run" step so that the flow's libraries, layer RC and results folder are those of synthesis.
# Slow corner (WC), setup, data pins only: recovery and removal checks of the asynchronous resets
# are off, as the reset nets are not buffered before placement. Writes, in the reports folder:
#   sta_clocks.txt        one line per clock: name, period
#   sta_setup.txt         one line per path group (capture clock): worst slack, negative-slack sum,
#                         violating endpoint count
#   sta_check_setup.txt   the timer's constraint checks (unconstrained endpoints listed)
#   sta_waived.txt        one line per named unconstrained pattern with its reason
#   sta_crossings.txt     per ordered pair of clocks of two families: the crossing paths, their
#                         worst slack and those not bounded by a maximum delay
#                         (syn/sta_crossings.tcl)
#   sta_exceptions.txt    the exceptions that can cut a path, as the timer holds them
#   sta_worst.txt         the worst setup paths in full
#   sta_done.txt          written last: the run completed
source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [file normalize [info script]]] sta_crossings.tcl]
load_design 1_2_yosys.v 1_2_yosys.sdc

set sta_recovery_removal_checks_enabled 0
set corner WC
set rdir $::env(REPORTS_DIR)
file delete -force $rdir/sta_done.txt

# Clocks
set f [open $rdir/sta_clocks.txt w]
foreach clk [all_clocks] {
  puts $f [format "clock %s %.1f" [get_name $clk] [get_property $clk period]]
}
close $f

# Worst slack and negative-slack sum per capture clock: every endpoint's worst path, grouped by
# the clock that captures it (ports with an output delay count under that delay's clock).
array unset wns
array unset tns
array unset nvio
set ends [find_timing_paths -path_delay max -corner $corner -group_path_count 100000000 \
            -endpoint_path_count 1 -unique_paths_to_endpoint]
foreach pe $ends {
  set clk [$pe target_clk]
  if {$clk eq "NULL"} { continue }
  set name [get_name $clk]
  set slack [$pe slack]
  if {![info exists wns($name)] || $slack < $wns($name)} { set wns($name) $slack }
  if {![info exists tns($name)]} {
    set tns($name) 0.0
    set nvio($name) 0
  }
  if {$slack < 0} {
    set tns($name) [expr {$tns($name) + $slack}]
    incr nvio($name)
  }
}
set f [open $rdir/sta_setup.txt w]
foreach name [lsort [array names wns]] {
  puts $f [format "setup %s %.1f %.1f %d" $name [expr {$wns($name) * 1e12}] \
             [expr {$tns($name) * 1e12}] $nvio($name)]
}
close $f

# Constraint checks: unconstrained endpoints, register clock pins with no clock or several
# clocks, inputs with no delay, combinational loops, generated clocks without a master path
check_setup -verbose -unconstrained_endpoints -multiple_clock -no_clock -no_input_delay -loops \
  -generated_clocks > $rdir/sta_check_setup.txt

if {![info exists ::arp_unconstrained]} { error "constraints: no arp_unconstrained list" }
set f [open $rdir/sta_waived.txt w]
foreach {pattern reason} $::arp_unconstrained {
  puts $f [format "waived %s %s" $pattern $reason]
}
close $f

# Clock crossings (setup) and the exceptions that can cut a path
arp_crossings $rdir/sta_crossings.txt [list $corner] {setup}
arp_exceptions $rdir/sta_exceptions.txt $rdir/sta_written.sdc

report_checks -path_delay max -corner $corner -group_path_count 5 -format full_clock_expanded \
  -fields {fanout cap slew} > $rdir/sta_worst.txt

set f [open $rdir/sta_done.txt w]
puts $f "done"
close $f
