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

# The clock families are asynchronous to each other: aon_clk, apb_clk, and each source with the
# output clock domains it reaches through the generators. Every crossing between them goes through
# the common synchronizer cells (two-flop synchronizer, reset synchronizer, handshake crossing,
# asynchronous FIFO, the mux enable chains).
set groups [list -group [get_clocks aon_clk] -group [get_clocks apb_clk]]
foreach s $src_clocks { lappend groups -group [get_clocks $s] }
set_clock_groups -asynchronous {*}$groups

# ------------------------------------------------------------------------------------------------
# Ports. Inputs are asynchronous (synchronized inside) except the APB bus, which is timed in
# apb_clk; outputs leave flops. Delays of 20 % of the period on every port against the clock that
# launches or captures it: the APB bus in apb_clk; the reset domain outputs in the output clock
# whose release synchronizer drives them; everything else in aon_clk (the asynchronous inputs have
# no capturing clock of their own: aon_clk bounds their path to the first synchronizer flop).
# ------------------------------------------------------------------------------------------------
set clk_ports {aon_clk_i apb_clk_i ref_clk_i pll_clk_i}
set apb_in_names {psel_i penable_i pwrite_i paddr_i pwdata_i pstrb_i pprot_i}
set apb_out_names {pready_o prdata_o pslverr_o}
proc arp_base {name} { regsub {\[.*\]$} $name {} base; return $base }
foreach p [all_inputs] {
  set base [arp_base [get_full_name $p]]
  if {[lsearch -exact $clk_ports $base] >= 0} { continue }
  if {[lsearch -exact $apb_in_names $base] >= 0} {
    set_input_delay [expr 0.2 * $apb_period] -clock apb_clk $p
  } else {
    set_input_delay [expr 0.2 * $aon_period] -clock aon_clk $p
  }
}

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
      set_output_delay [expr 0.2 * $out_period] -clock $s -add_delay $p
    }
    continue
  }
  if {[lsearch -exact $apb_out_names $base] >= 0} {
    set_output_delay [expr 0.2 * $apb_period] -clock apb_clk $p
  } else {
    set_output_delay [expr 0.2 * $aon_period] -clock aon_clk $p
  }
}

# Endpoints left unconstrained on purpose, each with its reason (read by the synthesis and layout
# reports: an unconstrained endpoint not matched here fails make synth and make pnr). Patterns
# match full names.
set arp_unconstrained {
  {gclk_o*} {gated output clocks: the clock itself leaves here, timed by the receiver's clock tree}
}
