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
#   clk_i, ack_clk_i      the reset synchronizer cell of the block's own resets, used once in
#                         aon_clk and once in apb_clk: one clock on both, apb_clk, the faster use
set aon_period 5000
set apb_period 2500
set out_period 1600
# Port budgets, as fractions of the period of the port's clock (minimum and maximum delay alike,
# below).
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

set clk_port_names {aon_clk_i apb_clk_i src_clk_i tgt_clk_i clk_i ack_clk_i}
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

# The same asynchronous exceptions as the whole block: aon_clk, apb_clk and each source clock
# (with the output clock logic it reaches) are asynchronous to each other, every crossing between
# them going through a common synchronizer cell (two-flop synchronizer, reset synchronizer,
# handshake crossing, asynchronous FIFO, the mux enable chains), and a path between two sources
# through one generator does not exist in operation (the mux passes one source at a time). The
# target clocks of the reset controller are the output clock logic: their release synchronizers
# take the reset request from aon_clk through a reset synchronizer cell.
if {[llength $groups] > 1} {
  set args {}
  foreach g $groups { lappend args -group [get_clocks $g] }
  set_clock_groups -asynchronous {*}$args
}

# ------------------------------------------------------------------------------------------------
# Ports. Each data port is timed against one clock:
#   - the APB side of the APB slave (the bus, presetn_i, apb_rst_ni): apb_clk;
#   - the reset domain outputs rst_no[r] of the reset controller: tgt_clk_<r>, the clock of the
#     release synchronizer that drives it;
#   - every other port of a unit with aon_clk_i: aon_clk; of the reset synchronizer cell: its
#     clock. Asynchronous inputs (pins synchronized inside) have no clock of their own: the clock
#     of their first synchronizer flop bounds their path.
# Budget of a port between two units: the input delay is the sending unit's clock-to-output, its
# logic after the flop and the wire; the output delay is the wire, the receiving unit's logic
# before its flop and the setup. A unit keeps 70 % of the period for a path from an input or to
# an output and 40 % for a path from an input to an output. The minimum delays equal the maximum
# ones, as in the whole block's constraints: the hold of a path between two units depends on the
# two units' clock trees in the block and is not checked here (a minimum input delay of 0 would
# take the sender's clock latency as none: the flow's hold repair cannot then fix an input that
# reaches a synchronizer flop directly, and stopped at its buffer limit on the clock controller).
# The clock generator's clk_o and clk_free_o carry the clock itself and get no delay (below).
# ------------------------------------------------------------------------------------------------
set apb_names {psel_i penable_i pwrite_i paddr_i pwdata_i pstrb_i pprot_i pready_o prdata_o
  pslverr_o presetn_i apb_rst_ni}
set clk_out_names {clk_o clk_free_o}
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

foreach p [all_inputs] {
  if {[lsearch -exact $clk_port_names [arp_base [get_full_name $p]]] >= 0} { continue }
  lassign [arp_port_clock $p] clk period
  set_input_delay [expr {$in_frac * $period}] -clock $clk $p
}
foreach p [all_outputs] {
  if {$has_src && [lsearch -exact $clk_out_names [arp_base [get_full_name $p]]] >= 0} {
    continue
  }
  lassign [arp_port_clock $p] clk period
  set_output_delay [expr {$out_frac * $period}] -clock $clk $p
}

# Endpoints left unconstrained on purpose, each with its reason (read by the layout reports: an
# unconstrained endpoint not matched here fails make pnr). Patterns match full names.
set arp_unconstrained {
  {clk_o} {clock generator: the gated output clock leaves here, timed by its receiver's clock tree}
  {clk_free_o} {clock generator: the divider output clock leaves here, the reset targets' clock}
}
