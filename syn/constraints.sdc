# Arroyo-PMU timing constraints (ASAP7 units: ps), both configurations.
# aon_clk 200 MHz, apb_clk 400 MHz, clock sources and output clock logic 625 MHz.
# Only commands and collections of the flow's timer (OpenSTA) are used; instance names are those
# of the flattened synthesis netlist (hierarchy joined by dots).
set aon_period 5000
set apb_period 2500
set out_period 1600

create_clock -name aon_clk -period $aon_period [get_ports aon_clk_i]
create_clock -name apb_clk -period $apb_period [get_ports apb_clk_i]
create_clock -name ref_clk -period $out_period [get_ports ref_clk_i]
set src_clocks [list ref_clk]
proc arp_pll_clock {port} {
  # Clock name of a PLL input: pll_clk_<index>
  if {![regexp {\[([0-9]+)\]$} [get_name $port] all i]} { set i 0 }
  return pll_clk_$i
}
foreach p [get_ports pll_clk_i*] {
  set n [arp_pll_clock $p]
  create_clock -name $n -period $out_period $p
  lappend src_clocks $n
}

# ------------------------------------------------------------------------------------------------
# Output clock domains. Each clock generator has a glitch-free mux over every source, a divider on
# the mux output, and the output gate on the divider output. The two clock roots are found from
# the generator's two integrated clock gates: the net into the divider's bypass gate is the mux
# output, the net into the output gate is the divider output (traced back through any buffer or
# inverter to the cell that combines the clocks). No clock is defined on these roots: each source
# clock reaches them by propagation through the mux and, on the divider root, through the
# divider's bypass gate, that is at the divider's fastest ratio (ratio 1), so every flop of the
# domain (divider, ratio crossing destination, gate enable logic, reset release synchronizers of
# the reset domains on the clock) is timed in every source clock at the source's 625 MHz, and the
# gated clock leaves the block at gclk_o[c] the same way. A clock of its own per source on one
# root (divide_by 1 generated clocks) would express the same timing, but the layout flow's clock
# tree synthesis takes the root net of every clock and refuses two clocks on one net; so the
# roots are only found and checked here. Paths between two sources through one generator are not
# timed: the source families are asynchronous (below), and the mux passes one source at a time.
# ------------------------------------------------------------------------------------------------
proc arp_driver {pin} {
  # The output pin that drives the net of an input pin.
  return [get_pins -of_objects [get_nets -of_objects $pin] -filter "direction == output"]
}
proc arp_root {pin} {
  # The first cell output behind an input pin that is not a buffer or an inverter.
  return [arp_trace [arp_driver $pin]]
}
proc arp_port_root {port} {
  # The first cell output behind an output port that is not a buffer or an inverter (the port's
  # net has the port's name in the flattened netlist).
  set net [get_nets -quiet [get_full_name $port]]
  if {[llength $net] != 1} { return {} }
  return [arp_trace [get_pins -of_objects $net -filter "direction == output"]]
}
proc arp_trace {drv} {
  # Back from an output pin through buffers and inverters (cells with one input).
  for {set i 0} {$i < 16 && [llength $drv] == 1} {incr i} {
    set ins [get_pins -of_objects [get_cells -of_objects $drv] -filter "direction == input"]
    if {[llength $ins] != 1} { break }
    set drv [arp_driver [lindex $ins 0]]
  }
  return $drv
}

# gen_roots: generator index -> {mux root pin, divider root pin, output port} (checked, no clock
# defined on them)
array unset gen_roots
foreach icg [get_cells *u_clk_gen.u_div.u_byp_gate.u_icg] {
  set name [get_full_name $icg]
  if {![regexp {g_clk\\?\[([0-9]+)\\?\]\.u_clk_gen\.} $name all c]} {
    error "constraints: no clock index in $name"
  }
  set gen [string range $name 0 [expr {[string first ".u_div.u_byp_gate.u_icg" $name] - 1}]]
  set mux_root [arp_root [get_pins $name/CLK]]
  set div_root [arp_root [get_pins $gen.u_gate.u_icg/CLK]]
  if {[llength $mux_root] != 1 || [llength $div_root] != 1} {
    error "constraints: clock roots of generator $c not found"
  }
  # The output port of generator c: gclk_o[c], driven by its output gate
  set port {}
  foreach p [get_ports gclk_o*] {
    if {[get_full_name $p] eq "gclk_o\[$c\]"} { set port $p }
  }
  set port_root [expr {[llength $port] == 1 ? [arp_port_root $port] : {}}]
  if {[llength $port] != 1 || [llength $port_root] != 1 ||
      [get_full_name $port_root] ne "$gen.u_gate.u_icg/GCLK"} {
    error "constraints: gclk_o\[$c\] is not driven by the output gate of generator $c"
  }
  set gen_roots($c) [list $mux_root $div_root $port]
}
if {[array size gen_roots] == 0} { error "constraints: no clock generator found" }

# ------------------------------------------------------------------------------------------------
# Clock crossings. The clock families are asynchronous to each other: aon_clk, apb_clk, and each
# source with the output clock domains it reaches through the generators. Every crossing between
# them goes through a common synchronizer cell (two-flop synchronizer, reset synchronizer,
# handshake crossing, asynchronous FIFO, the mux enable chains), and each of those cells needs a
# bounded delay on its crossing path, not a cut: a synchronizer's latency, the handshake
# crossing's held data (taken two destination edges after its request) and the FIFO's entries
# (read only after their pointer has passed the synchronizer) assume that the path into the
# destination flops takes less than about one destination period. So no clock groups and no
# false path on setup: every path from one family to another gets a datapath-only maximum delay
# of one period of the capturing clock (set_max_delay -ignore_clock_latency: launch and capture
# clock latencies left out, the capture flop's setup counted). A false path, like clock groups,
# would win over any maximum delay, so none is set on setup between clocks. Hold between two
# families is not a requirement of a synchronizer (its first flop may go metastable by design,
# the second resolves it): a false path on hold only.
#
# Paths between two sources through one generator (a flop behind the mux timed in one source,
# captured by a flop behind the mux timed in another) do not exist in operation, the mux passing
# one source at a time; they fall under the same bound, which the same path meets in one source
# (both sources have one period and one phase here).
# ------------------------------------------------------------------------------------------------
set all_clks [concat aon_clk apb_clk $src_clocks]
proc arp_clock_period {name} {
  return [get_property [get_clocks $name] period]
}
foreach a $all_clks {
  foreach b $all_clks {
    if {$a eq $b} { continue }
    set_max_delay -ignore_clock_latency -from [get_clocks $a] -to [get_clocks $b] \
      [arp_clock_period $b]
    set_false_path -hold -from [get_clocks $a] -to [get_clocks $b]
  }
}

# The Gray pointers of the asynchronous FIFOs (the APB slave's command and response FIFOs,
# between apb_clk and aon_clk): each bit to the first flop of its synchronizer within one period
# of the faster of the two clocks, so that the bits of one pointer are sampled within less than
# one period of either clock (the timer has no bus skew check: a maximum delay with every
# minimum delay above zero bounds the skew): the reading side then sees the old or the new
# pointer, never a mix of two increments.
set gray_ff [get_cells -quiet {*.u_wgray_sync.meta_q* *.u_rgray_sync.meta_q*}]
if {[llength $gray_ff] == 0} { error "constraints: no Gray pointer synchronizer found" }
set_max_delay -ignore_clock_latency -from [get_clocks {apb_clk aon_clk}] -to $gray_ff \
  [expr {min($apb_period, $aon_period)}]

# ------------------------------------------------------------------------------------------------
# Ports. Maximum delays of 20 % of the period against the clock that launches or captures them:
# the APB bus in apb_clk; the reset domain outputs in the output clock whose release synchronizer
# drives them; every other port in aon_clk. Minimum delays (hold):
#   - APB bus inputs (psel_i to pprot_i, synchronous to apb_clk): 0, the bus may change at the
#     clock edge at the pin (no hold budget of the SoC is assumed);
#   - every other input is asynchronous (synchronized inside: the resets, wake, handshake and
#     sensor inputs, droop_i, the clock Q-Channel inputs) or static (dft_test_en_i, set before
#     the clocks run in test): a false path on hold, for the reason of the clock crossings
#     above. Their maximum delay is aon_clk's for the inputs whose first flop is in aon_clk; an
#     input whose first flop is in another clock (droop_i and clk_qacceptn_i in the source and
#     output clocks, presetn_i in apb_clk, the resets' release synchronizers in the output
#     clocks) has no clock relation to aon_clk, so its path from the pin is bounded by one
#     period of the capturing clock (a datapath-only maximum delay that adds back the pin's
#     aon_clk input delay, which the timer counts in the path);
#   - outputs: 0, a receiver with no hold budget of its own, every output leaving a flop.
# Every data input is driven by an ASAP7 BUFx2 (BUFx2_ASAP7_75t_R: a moderate SoC driver) and
# every output drives 10 fF (about 50 um of signal wire at the platform's 0.17 fF per um and a
# few cell inputs at the receiver). The clock inputs are the roots of the block's clock trees
# and get neither.
# ------------------------------------------------------------------------------------------------
set clk_ports {aon_clk_i apb_clk_i ref_clk_i pll_clk_i}
set apb_in_names {psel_i penable_i pwrite_i paddr_i pwdata_i pstrb_i pprot_i}
set apb_out_names {pready_o prdata_o pslverr_o}
set port_drive_cell BUFx2_ASAP7_75t_R
set port_load 10.0
proc arp_base {name} { regsub {\[.*\]$} $name {} base; return $base }
set async_in {}
foreach p [all_inputs] {
  set base [arp_base [get_full_name $p]]
  if {[lsearch -exact $clk_ports $base] >= 0} { continue }
  set_driving_cell -lib_cell $port_drive_cell $p
  if {[lsearch -exact $apb_in_names $base] >= 0} {
    set_input_delay -max [expr 0.2 * $apb_period] -clock apb_clk $p
    set_input_delay -min 0 -clock apb_clk $p
  } else {
    set_input_delay [expr 0.2 * $aon_period] -clock aon_clk $p
    lappend async_in $p
  }
}
if {[llength $async_in] == 0} { error "constraints: no asynchronous input found" }
set_false_path -hold -from $async_in
foreach c $all_clks {
  if {$c eq "aon_clk"} { continue }
  set_max_delay -ignore_clock_latency -from $async_in -to [get_clocks $c] \
    [expr {[arp_clock_period $c] + 0.2 * $aon_period}]
}
set_load $port_load [all_outputs]

# rst_clk: reset domain -> generator of its target clock, from the clock of the last flop of the
# reset domain's release synchronizer in the reset controller
array unset div_gen
foreach c [array names gen_roots] {
  set div_gen([get_full_name [lindex $gen_roots($c) 1]]) $c
}
array unset rst_clk
foreach ff [get_cells *u_rst_ctrl.g_rst*.u_rst_sync.stage_q*] {
  set name [get_full_name $ff]
  if {![regexp {g_rst\\?\[([0-9]+)\\?\]\.u_rst_sync\.} $name all r]} {
    error "constraints: no reset domain index in $name"
  }
  set root [arp_root [get_pins $name/CLK]]
  if {[llength $root] != 1 || ![info exists div_gen([get_full_name $root])]} {
    error "constraints: $name is not clocked by a divider output"
  }
  set rst_clk($r) $div_gen([get_full_name $root])
}

foreach p [all_outputs] {
  set base [arp_base [get_full_name $p]]
  if {$base eq "gclk_o"} {
    # gclk_o carries the gated output clocks themselves (the source clocks reach it through the
    # generator, above): the receiving logic is timed in those clocks, so the port has no data
    # delay.
    continue
  }
  if {$base eq "rst_no"} {
    # Released by the reset synchronizer of the reset domain in its target clock (a divider
    # output); the receiver's flops are on that clock's gated output: timed against every source
    # clock, each of which reaches that generator's divider output (one source at a time).
    if {![regexp {\[([0-9]+)\]$} [get_full_name $p] all r] || ![info exists rst_clk($r)]} {
      error "constraints: no target clock found for [get_full_name $p]"
    }
    foreach s $src_clocks {
      set_output_delay -max [expr 0.2 * $out_period] -clock $s -add_delay $p
      set_output_delay -min 0 -clock $s -add_delay $p
    }
    continue
  }
  if {[lsearch -exact $apb_out_names $base] >= 0} {
    set_output_delay -max [expr 0.2 * $apb_period] -clock apb_clk $p
    set_output_delay -min 0 -clock apb_clk $p
  } else {
    set_output_delay -max [expr 0.2 * $aon_period] -clock aon_clk $p
    set_output_delay -min 0 -clock aon_clk $p
  }
}

# Endpoints left unconstrained on purpose, each with its reason (read by the synthesis and layout
# reports: an unconstrained endpoint not matched here fails make synth and make pnr). Patterns
# match full names.
set arp_unconstrained {
  {gclk_o*} {gated output clocks: the clock itself leaves here, timed by the receiver's clock tree}
}
