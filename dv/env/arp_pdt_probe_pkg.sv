// Storage of the DVFS divider and PLL fallback hook observations (specification: PLL manager,
// DVFS controller and thermal manager, interfaces between units), and the periods of the output
// clocks. The hook probe bound into the clock controller and the clock probe write it; the unit
// checker reads it. The DVFS frequency-change measurement starts at the aon_clk edge at which a
// DVFS controller raises its divider command, an internal signal, so it is observed here; every
// expected value still comes from the reference models.
package arp_pdt_probe_pkg;
  localparam int unsigned MAXK = 4;
  localparam int unsigned MAXP = 8;

  bit present;  // the probe is bound and running
  // Current levels, updated at every change
  logic div_req[MAXK];
  logic [3:0] div_m1[MAXK];
  logic div_ack[MAXK];
  logic fb_req[MAXP];
  logic fb_ack[MAXP];
  // Times of the last edges (the aon_clk edge at which the flop driving the hook changed)
  realtime div_req_rise_t[MAXK];
  realtime div_ack_rise_t[MAXK];
  int unsigned n_div_req[MAXK];  // divider commands since the last clear
  int unsigned n_fb_req[MAXP];  // fallback requests since the last clear
  realtime fb_req_rise_t[MAXP];
  realtime fb_ack_fall_t[MAXP];

  // DVFS controllers (probe bound into each arp_dvfs): instance id in binding order, the
  // aon_clk edge of the last divider command and of the last time the status reached its target
  // (frequency and voltage point equal to the effective target, busy low). The checker maps an
  // id to its DVFS domain by the divider command, seen at the same edge on the clock controller.
  int unsigned n_dvfs_probe;
  realtime dv_div_rise_t[MAXK];
  realtime dv_at_tgt_t[MAXK];
  int unsigned dv_n_div[MAXK];

  // Output clocks (arp_pdt_clk_probe on every gclk_o): rising edges and the shortest and longest
  // period since the unit checker last cleared the count, and the time of the last rising edge
  localparam int unsigned MAXC = 64;
  int unsigned clk_n[MAXC];
  realtime clk_per_min[MAXC];
  realtime clk_per_max[MAXC];
  realtime clk_last_rise[MAXC];

  function automatic int unsigned register_dvfs();
    n_dvfs_probe++;
    return n_dvfs_probe - 1;
  endfunction
endpackage
