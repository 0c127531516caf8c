# Timing and routing check of the routed design (make pnr), run by the OpenROAD flow's "run" step
# after the flow's last stage, so that the flow's libraries (one set per corner), layer RC and
# results folder are those of the layout. Propagated clocks, the extracted parasitics of the
# flow's final stage, every corner of CORNERS (WC slow, BC fast), setup and hold, recovery and
# removal of the asynchronous resets included. Writes, in the reports folder:
#   pnr_clocks.txt        one line per clock: name, period
#   pnr_timing.txt        one line per corner, check (setup or hold) and path group (capture
#                         clock): worst slack, negative-slack sum, violating endpoint count
#   pnr_route.txt         signal nets, nets of two or more pins, those without routing wires
#   pnr_area.txt          logic and physical-only cell counts, cell area, core area
#   pnr_check_setup.txt   the timer's constraint checks (unconstrained endpoints listed)
#   pnr_waived.txt        one line per named unconstrained pattern with its reason
#   pnr_crossings.txt     per corner, check and ordered pair of clocks of two families: the
#                         crossing paths, their worst slack and those not bounded by a maximum
#                         delay (syn/sta_crossings.tcl)
#   pnr_exceptions.txt    the exceptions that can cut a path, as the timer holds them
#   pnr_worst.txt         the worst setup and hold paths of each corner in full
#   pnr_done.txt          written last: the run completed
source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [file normalize [info script]]] sta_crossings.tcl]
load_design 6_final.odb 6_final.sdc

set rdir $::env(REPORTS_DIR)
file delete -force $rdir/pnr_done.txt
if {![env_var_exists_and_non_empty CORNERS]} { error "sta_final: no CORNERS in the flow settings" }

set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} { error "sta_final: no extracted parasitics $spef" }
set_propagated_clock [all_clocks]
read_spef $spef
set sta_recovery_removal_checks_enabled 1

# Clocks
set f [open $rdir/pnr_clocks.txt w]
foreach clk [all_clocks] {
  puts $f [format "clock %s %.1f" [get_name $clk] [get_property $clk period]]
}
close $f

# Worst slack and negative-slack sum per corner, check and capture clock: every endpoint's worst
# path, grouped by the clock that captures it (ports with an output delay count under that
# delay's clock).
set f [open $rdir/pnr_timing.txt w]
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    array unset wns
    array unset tns
    array unset nvio
    set ends [find_timing_paths -path_delay $delay -corner $corner -group_path_count 100000000 \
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
    foreach name [lsort [array names wns]] {
      puts $f [format "%s %s %s %.1f %.1f %d" $check $corner $name [expr {$wns($name) * 1e12}] \
                 [expr {$tns($name) * 1e12}] $nvio($name)]
    }
  }
}
close $f

# Routing: every signal net with two or more pins (instance pins and ports) must have routing
# wires; the flow's own check (design_is_routed) is written beside it.
set nets 0
set multi 0
set unrouted {}
foreach net [[ord::get_db_block] getNets] {
  set type [$net getSigType]
  if {$type eq "POWER" || $type eq "GROUND"} { continue }
  incr nets
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} { continue }
  incr multi
  if {[$net getWire] eq "NULL"} { lappend unrouted [$net getName] }
}
set f [open $rdir/pnr_route.txt w]
puts $f [format "nets %d multipin %d unrouted %d" $nets $multi [llength $unrouted]]
puts $f [format "design_is_routed %d" [design_is_routed]]
foreach n [lrange $unrouted 0 49] { puts $f "unrouted $n" }
close $f

# Cells and area: logic cells (every instance but taps, end caps and fillers), physical-only
# cells, the area of every cell but the fillers, and the core area (um^2).
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set ninst 0
set nphys 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  set a [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {$type eq "CORE_SPACER"} {
    incr nphys
    continue
  }
  if {[string match "CORE_WELLTAP" $type] || [string match "ENDCAP*" $type]} {
    incr nphys
  } else {
    incr ninst
  }
  set area [expr {$area + $a}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set f [open $rdir/pnr_area.txt w]
puts $f "instances $ninst"
puts $f "physical $nphys"
puts $f [format "area %.3f" $area]
puts $f [format "core_area %.3f" $core_area]
close $f

# Constraint checks: unconstrained endpoints, register clock pins with no clock or several
# clocks, inputs with no delay, combinational loops, generated clocks without a master path
check_setup -verbose -unconstrained_endpoints -multiple_clock -no_clock -no_input_delay -loops \
  -generated_clocks > $rdir/pnr_check_setup.txt

# The named unconstrained endpoints: the flow's final constraints are written by the timer
# (commands only), so the list is taken from the project's constraints file itself.
set f [open $::env(SDC_FILE) r]
set cmd ""
foreach line [split [read $f] "\n"] {
  if {$cmd eq "" && ![string match "set arp_unconstrained *" $line]} { continue }
  append cmd $line "\n"
  if {[info complete $cmd]} { break }
}
close $f
if {$cmd eq "" || ![info complete $cmd]} { error "constraints: no arp_unconstrained list" }
eval $cmd
set f [open $rdir/pnr_waived.txt w]
foreach {pattern reason} $::arp_unconstrained {
  puts $f [format "waived %s %s" $pattern $reason]
}
close $f

# Clock crossings (setup and hold, recovery and removal included) and the exceptions that can cut
# a path
arp_crossings $rdir/pnr_crossings.txt $::env(CORNERS) {setup hold}
arp_exceptions $rdir/pnr_exceptions.txt $rdir/pnr_written.sdc

file delete -force $rdir/pnr_worst.txt
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -path_delay $delay -corner $corner -group_path_count 3 \
      -format full_clock_expanded -fields {fanout cap slew} >> $rdir/pnr_worst.txt
  }
}

set f [open $rdir/pnr_done.txt w]
puts $f "done"
close $f
