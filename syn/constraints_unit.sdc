# Arroyo-PMU timing constraints of one unit of the Bring-up configuration (make pnr, unit by
# unit; ASAP7 units: ps). One file for every unit: the clocks are created on whichever of the
# unit's clock ports exist, and every other port gets an input or output delay against the clock
# of the logic that drives or samples it. Only commands and collections of the flow's timer
# (OpenSTA) are used.
#
# Clocks (the whole block's, syn/constraints.sdc): aon_clk 5000, apb_clk 2500, the clock sources
# and the output clock logic 1600 (625 MHz).
#   aon_clk_i             aon_clk
#   apb_clk_i             apb_clk
#   src_clk_i[s]          clock generator sources: s = 0 ref_clk, s = 1 + p pll_clk_<p>
#   tgt_clk_i[r]          reset controller: the divider output of reset domain r's clock
#                         generator (tgt_clk_<r>, 625 MHz, the generator's fastest ratio)
#   mon_clk_i             clock frequency monitor: the monitored clock (a PLL output or the
#                         reference clock, mon_clk, 625 MHz)
#   clk_i, ack_clk_i      the reset synchronizer cell of the block's own resets, used once in
#                         aon_clk and once in apb_clk: one clock on both, apb_clk, the faster use
set aon_period 5000
set apb_period 2500
set out_period 1600
# Port budgets (maximum delays), as fractions of the period of the port's clock (below).
set in_frac  0.3
set out_frac 0.3

proc arp_base {name} { regsub {\[.*\]$} $name {} base; return $base }
proc arp_index {name} {
  if {![regexp {\[([0-9]+)\]$} $name all i]} { error "constraints: no index in $name" }
  return $i
}
proc arp_ports {base} {
  # The ports (bits) of one port name
  set out {}
  foreach p [get_ports -quiet ${base}*] {
    if {[arp_base [get_full_name $p]] eq $base} { lappend out $p }
  }
  return $out
}

set clk_port_names {aon_clk_i apb_clk_i src_clk_i tgt_clk_i mon_clk_i clk_i ack_clk_i}
set groups {}
if {[llength [arp_ports aon_clk_i]]} {
  create_clock -name aon_clk -period $aon_period [arp_ports aon_clk_i]
  lappend groups [list aon_clk]
}
if {[llength [arp_ports apb_clk_i]]} {
  create_clock -name apb_clk -period $apb_period [arp_ports apb_clk_i]
  lappend groups [list apb_clk]
}
if {[llength [arp_ports clk_i]]} {
  if {[llength [arp_ports aon_clk_i]] || [llength [arp_ports apb_clk_i]]} {
    error "constraints: clk_i beside aon_clk_i or apb_clk_i"
  }
  create_clock -name apb_clk -period $apb_period [concat [arp_ports clk_i] [arp_ports ack_clk_i]]
  lappend groups [list apb_clk]
} elseif {[llength [arp_ports ack_clk_i]]} {
  error "constraints: ack_clk_i without clk_i"
}
# Clock generator: each source its own clock (the sources are asynchronous to each other)
foreach p [arp_ports src_clk_i] {
  set s [arp_index [get_full_name $p]]
  set n [expr {$s == 0 ? "ref_clk" : "pll_clk_[expr {$s - 1}]"}]
  create_clock -name $n -period $out_period $p
  lappend groups [list $n]
}
# Clock frequency monitor: the monitored clock, asynchronous to aon_clk
if {[llength [arp_ports mon_clk_i]]} {
  create_clock -name mon_clk -period $out_period [arp_ports mon_clk_i]
  lappend groups [list mon_clk]
}
# Reset controller: one clock per target clock input, all in one group. In the block each is a
# divider output that every source clock reaches, and two of them on one source are timed
# against each other there; here they are timed against each other always (one group, one
# phase), which is no weaker.
set tgt {}
foreach p [arp_ports tgt_clk_i] {
  set n tgt_clk_[arp_index [get_full_name $p]]
  create_clock -name $n -period $out_period $p
  lappend tgt $n
}
if {[llength $tgt]} { lappend groups $tgt }
if {[llength $groups] == 0} { error "constraints: the unit has no clock port" }

# Clock crossings, as in the whole block's constraints: aon_clk, apb_clk and each source clock
# (with the output clock logic it reaches) are asynchronous to each other, every crossing between
# them going through a common synchronizer cell (two-flop synchronizer, reset synchronizer,
# handshake crossing, asynchronous FIFO, the mux enable chains), each of which needs a bounded
# delay on its crossing path. So no clock groups and no false path on setup (either would win
# over a maximum delay): every path from one family to another gets a datapath-only maximum delay
# of one period of the capturing clock (launch and capture clock latencies left out, the capture
# flop's setup counted), and hold between two families, not a requirement of a synchronizer (its
# first flop may go metastable by design), a false path on hold only. A path between two sources
# through one generator does not exist in operation (the mux passes one source at a time) and
# falls under the same bound. The target clocks of the reset controller are one family (the
# output clock logic): their release synchronizers take the reset request from aon_clk through a
# reset synchronizer cell.
proc arp_clock_period {name} {
  return [get_property [get_clocks $name] period]
}
proc arp_family {name} {
  # The clock family of a clock (its group above)
  global groups
  foreach g $groups {
    if {[lsearch -exact $g $name] >= 0} { return $g }
  }
  error "constraints: clock $name in no group"
}
set all_clks [concat {*}$groups]
foreach a $all_clks {
  foreach b $all_clks {
    if {[arp_family $a] eq [arp_family $b]} { continue }
    set_max_delay -ignore_clock_latency -from [get_clocks $a] -to [get_clocks $b] \
      [arp_clock_period $b]
    set_false_path -hold -from [get_clocks $a] -to [get_clocks $b]
  }
}

# The Gray pointers of an asynchronous FIFO (the APB slave's, between apb_clk and aon_clk): each
# bit to the first flop of its synchronizer within one period of the faster clock, so that the
# bits of one pointer are sampled within less than one period of either clock (the timer has no
# bus skew check: a maximum delay with every minimum delay above zero bounds the skew).
set gray_ff [get_cells -quiet {*.u_wgray_sync.meta_q* *.u_rgray_sync.meta_q*}]
if {[llength $gray_ff]} {
  if {![llength [get_clocks -quiet apb_clk]] || ![llength [get_clocks -quiet aon_clk]]} {
    error "constraints: Gray pointer synchronizers without apb_clk and aon_clk"
  }
  set_max_delay -ignore_clock_latency -from [get_clocks {apb_clk aon_clk}] -to $gray_ff \
    [expr {min($apb_period, $aon_period)}]
}

# ------------------------------------------------------------------------------------------------
# Ports. Each data port is timed against one clock:
#   - the APB side of the APB slave (the bus, presetn_i, apb_rst_ni): apb_clk;
#   - the reset domain outputs rst_no[r] of the reset controller: tgt_clk_<r>, the clock of the
#     release synchronizer that drives it;
#   - every other port of a unit with aon_clk_i: aon_clk; of the reset synchronizer cell: its
#     clock.
# Budget of a port between two units (maximum delays): the input delay is the sending unit's
# clock-to-output, its logic after the flop and the wire; the output delay is the wire, the
# receiving unit's logic before its flop and the setup. A unit keeps 70 % of the period for a
# path from an input or to an output and 40 % for a path from an input to an output. An input
# whose path ends at a flop of another clock family (a crossing into the unit: the clock
# generator's ratio, gate arm, QACCEPTn and droop inputs in the source and output clocks, the
# reset controller's requests in the target clocks, the clock monitor's enable and request in the
# monitored clock) keeps 70 % of the capturing clock's period
# from the pin: a datapath-only maximum delay that adds back the pin's input delay, which the
# timer counts in the path.
# Minimum delays (hold): 0 on every port. Between two units of one clock the sender's flop may
# change its output at the clock edge and the receiver's flop may need its data at the edge (no
# hold budget is assumed on either side). The input delays of a clock are taken from the arrival
# of that clock at one of the unit's own registers (below): the sender hangs on the same clock
# tree, so its edge is no earlier than a flop's of the tree (a balanced tree is assumed; the skew
# between two units' flops is not budgeted). An input
# that reaches the first flop of a synchronizer (arp_sync2's first flop, the reset
# synchronizer's release chain) is asynchronous in the block (a pin synchronized inside, or a
# level from another clock): hold and removal there are not requirements, a false path on hold
# from every input to those flops.
# Every data input is driven by an ASAP7 BUFx2 (BUFx2_ASAP7_75t_R, about the strength of the
# neighbouring unit's flop or gate driving it) and every output drives 5 fF (about 20 um of
# signal wire at the platform's 0.17 fF per um and a few cell inputs of the neighbouring unit).
# The clock inputs get neither. The clock generator's clk_o and clk_free_o carry the clock itself
# and get no delay (below).
# ------------------------------------------------------------------------------------------------
set apb_names {psel_i penable_i pwrite_i paddr_i pwdata_i pstrb_i pprot_i pready_o prdata_o
  pslverr_o presetn_i apb_rst_ni}
set clk_out_names {clk_o clk_free_o}
set port_drive_cell BUFx2_ASAP7_75t_R
set port_load 5.0
set has_aon [llength [arp_ports aon_clk_i]]
set has_src [llength [arp_ports src_clk_i]]

proc arp_port_clock {p} {
  # Clock and period of a data port (see above)
  global apb_names has_aon tgt aon_period apb_period out_period
  set name [get_full_name $p]
  set base [arp_base $name]
  if {!$has_aon} { return [list apb_clk $apb_period] }
  if {[lsearch -exact $apb_names $base] >= 0 && [llength [get_clocks -quiet apb_clk]]} {
    return [list apb_clk $apb_period]
  }
  if {$base eq "rst_no" && [llength $tgt]} {
    set n tgt_clk_[arp_index $name]
    if {[lsearch -exact $tgt $n] < 0} { error "constraints: no target clock for $name" }
    return [list $n $out_period]
  }
  return [list aon_clk $aon_period]
}

# Reference of each clock's input delays (the reason above): the clock pin of one of the unit's
# registers on that clock (ideal, the port's, before the tree exists); a unit with no register on
# a clock keeps the port.
proc arp_ref_pin {clk} {
  set pins [all_registers -clock_pins -clock [get_clocks $clk]]
  if {[llength $pins] == 0} { return {} }
  return [lindex $pins 0]
}
array unset ref_pin
foreach c $all_clks { set ref_pin($c) [arp_ref_pin $c] }

array unset in_of_clk
set data_in {}
foreach p [all_inputs] {
  if {[lsearch -exact $clk_port_names [arp_base [get_full_name $p]]] >= 0} { continue }
  lassign [arp_port_clock $p] clk period
  set_driving_cell -lib_cell $port_drive_cell $p
  if {[llength $ref_pin($clk)]} {
    set_input_delay -max [expr {$in_frac * $period}] -clock $clk -reference_pin $ref_pin($clk) $p
    set_input_delay -min 0 -clock $clk -reference_pin $ref_pin($clk) $p
  } else {
    set_input_delay -max [expr {$in_frac * $period}] -clock $clk $p
    set_input_delay -min 0 -clock $clk $p
  }
  lappend in_of_clk($clk) $p
  lappend data_in $p
}
foreach clk [array names in_of_clk] {
  set in_delay [expr {$in_frac * [arp_clock_period $clk]}]
  foreach c $all_clks {
    if {[arp_family $c] eq [arp_family $clk]} { continue }
    set_max_delay -ignore_clock_latency -from $in_of_clk($clk) -to [get_clocks $c] \
      [expr {$in_delay + (1.0 - $in_frac) * [arp_clock_period $c]}]
  }
}
set sync_ff [get_cells -quiet {meta_q* *.meta_q* stage_q* *.stage_q*}]
if {[llength $data_in] && [llength $sync_ff]} {
  set_false_path -hold -from $data_in -to $sync_ff
}
foreach p [all_outputs] {
  if {$has_src && [lsearch -exact $clk_out_names [arp_base [get_full_name $p]]] >= 0} {
    continue
  }
  lassign [arp_port_clock $p] clk period
  set_output_delay -max [expr {$out_frac * $period}] -clock $clk $p
  set_output_delay -min 0 -clock $clk $p
}
set_load $port_load [all_outputs]

# Endpoints left unconstrained on purpose, each with its reason (read by the layout reports: an
# unconstrained endpoint not matched here fails make pnr). Patterns match full names.
set arp_unconstrained {
  {clk_o} {clock generator: the gated output clock leaves here, timed by its receiver's clock tree}
  {clk_free_o} {clock generator: the divider output clock leaves here, the reset targets' clock}
}
