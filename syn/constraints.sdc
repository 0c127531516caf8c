# Arroyo-PMU timing constraints (ASAP7 units: ps).
# aon_clk 200 MHz, apb_clk 400 MHz, clock sources and output clock logic 625 MHz.
set aon_period 5000
set apb_period 2500
set out_period 1600

create_clock -name aon_clk -period $aon_period [get_ports aon_clk_i]
create_clock -name apb_clk -period $apb_period [get_ports apb_clk_i]
create_clock -name ref_clk -period $out_period [get_ports ref_clk_i]
set src_clocks [list ref_clk]
foreach p [get_ports pll_clk_i*] {
  set n [string map {[ _ ] _} [get_name $p]]
  create_clock -name $n -period $out_period $p
  lappend src_clocks $n
}

# The three kinds of clock domain are asynchronous to each other: every crossing goes through the
# common synchronizer cells. Each clock source is asynchronous to the others.
set groups [list -group [get_clocks aon_clk] -group [get_clocks apb_clk]]
foreach c $src_clocks { lappend groups -group [get_clocks $c] }
set_clock_groups -asynchronous {*}$groups

# Ports: inputs are asynchronous (synchronized inside) except the APB bus, which is timed in
# apb_clk; outputs leave flops. Delays of 20 % of the period on every port.
set clk_ports {aon_clk_i apb_clk_i ref_clk_i}
set apb_in_names {psel_i penable_i pwrite_i paddr_i pwdata_i pstrb_i pprot_i}
set apb_out_names {pready_o prdata_o pslverr_o}
proc arp_base {name} { regsub {\[.*\]$} $name {} base; return $base }
foreach p [all_inputs] {
  set base [arp_base [get_full_name $p]]
  if {[lsearch -exact $clk_ports $base] >= 0 || $base eq "pll_clk_i"} { continue }
  if {[lsearch -exact $apb_in_names $base] >= 0} {
    set_input_delay [expr 0.2 * $apb_period] -clock apb_clk $p
  } else {
    set_input_delay [expr 0.2 * $aon_period] -clock aon_clk $p
  }
}
foreach p [all_outputs] {
  set base [arp_base [get_full_name $p]]
  if {$base eq "gclk_o" || $base eq "rst_no"} { continue }
  if {[lsearch -exact $apb_out_names $base] >= 0} {
    set_output_delay [expr 0.2 * $apb_period] -clock apb_clk $p
  } else {
    set_output_delay [expr 0.2 * $aon_period] -clock aon_clk $p
  }
}
