// Driver of every always-on input pin: holds the device models of all slots (a P-Channel and a
// Q-Channel model per slot, each answering its own signals), the bridge, clock Q-Channel, switch
// segment, PLL, regulator and sensor models, and once per aon_clk cycle (falling edge) feeds them
// the design's outputs and drives their outputs onto the pins.
class arp_pmu_driver;

  virtual arp_pmu_intf vif;
  arp_pch_dev pdev[NUM_PD][NUM_SLOT];
  arp_qch_dev qdev[NUM_PD][NUM_SLOT];
  arp_qch_dev brg[NUM_BRIDGE];
  arp_qch_dev cdev[NUM_CLK];
  arp_sw_seg lseg[NUM_PD][NUM_LGC_SEG];
  arp_sw_seg rseg[NUM_PD][NUM_RAM_SEG];
  arp_pll_model pll[NUM_PLL];
  arp_vreg_model vreg[NUM_DVFS];
  arp_ts_model ts[NUM_SENSOR];
  // Bounded waits of the test (wait_begin, wait_end), for the cycle watchdogs' messages
  int unsigned n_waiting;  // bounded waits in progress, each ended by its own count
  string waiting_for[$];  // what the named waits in progress wait for, innermost last
  string last_wait;  // the last named wait that ended

  function new(virtual arp_pmu_intf vif);
    this.vif  = vif;
    n_waiting = 0;
    last_wait = "";
    for (int d = 0; d < NUM_PD; d++) begin
      for (int s = 0; s < NUM_SLOT; s++) begin
        pdev[d][s] = new($sformatf("pd%0d.p%0d", d, s));
        qdev[d][s] = new($sformatf("pd%0d.q%0d", d, s));
      end
      for (int k = 0; k < NUM_LGC_SEG; k++) lseg[d][k] = new($sformatf("pd%0d.lgc%0d", d, k));
      for (int k = 0; k < NUM_RAM_SEG; k++) rseg[d][k] = new($sformatf("pd%0d.ram%0d", d, k));
    end
    for (int b = 0; b < NUM_BRIDGE; b++) brg[b] = new($sformatf("brg%0d", b));
    for (int c = 0; c < NUM_CLK; c++) cdev[c] = new($sformatf("clk%0d", c));
    for (int p = 0; p < NUM_PLL; p++) pll[p] = new($sformatf("pll%0d", p));
    for (int k = 0; k < NUM_DVFS; k++) vreg[k] = new($sformatf("vreg%0d", k));
    for (int k = 0; k < NUM_SENSOR; k++) ts[k] = new($sformatf("ts%0d", k));
  endfunction

  // The system sleep request, asynchronous to aon_clk: set to v at a random point of the aon_clk
  // period after the call (a whole number of ps), so the synchronizer sees it at any phase.
  task sleep_req(bit v);
    #(($urandom_range(AON_PERIOD_PS - 1, 1)) * 1ps);
    vif.sys_sleep_req = v;
  endtask

  // Models back to their reset state (power-on reset of the chip).
  function void reset_models();
    foreach (pdev[d, s]) pdev[d][s].reset();
    foreach (qdev[d, s]) qdev[d][s].reset();
    foreach (brg[b]) brg[b].reset();
    foreach (cdev[c]) cdev[c].reset();
    foreach (lseg[d, k]) lseg[d][k].reset();
    foreach (rseg[d, k]) rseg[d][k].reset();
    foreach (pll[p]) pll[p].reset();
    foreach (vreg[k]) vreg[k].reset();
    foreach (ts[k]) ts[k].reset();
    drive();
  endfunction

  // Random values on every model-driven pin (inside reset, to start from a random state).
  function void drive_random();
    vif.dev_paccept = {$urandom, $urandom, $urandom, $urandom};
    vif.dev_pdeny = {$urandom, $urandom, $urandom, $urandom};
    vif.dev_pactive = {
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    };
    vif.dev_qacceptn = {$urandom, $urandom, $urandom, $urandom};
    vif.dev_qdeny = {$urandom, $urandom, $urandom, $urandom};
    vif.dev_qactive = {$urandom, $urandom, $urandom, $urandom};
    vif.brg_qacceptn = NUM_BRIDGE'($urandom);
    vif.brg_qdeny = NUM_BRIDGE'($urandom);
    vif.brg_qactive = NUM_BRIDGE'($urandom);
    vif.lgc_seg_ack = {$urandom, $urandom, $urandom, $urandom};
    vif.ram_seg_ack = {$urandom, $urandom};
    vif.clk_qacceptn = {$urandom, $urandom};
    vif.clk_qdeny = {$urandom, $urandom};
    vif.clk_qactive = {$urandom, $urandom};
    vif.pll_lock = NUM_PLL'($urandom);
    vif.vreg_ack = NUM_DVFS'($urandom);
    vif.ts_ack = NUM_SENSOR'($urandom);
    vif.ts_data = {$urandom, $urandom, $urandom};
    vif.wake = NUM_WAKE'($urandom);
  endfunction

  function void drive();
    for (int d = 0; d < NUM_PD; d++) begin
      for (int s = 0; s < NUM_SLOT; s++) begin
        vif.dev_paccept[d][s]  = pdev[d][s].paccept;
        vif.dev_pdeny[d][s]    = pdev[d][s].pdeny;
        vif.dev_pactive[d][s]  = pdev[d][s].pactive;
        vif.dev_qacceptn[d][s] = qdev[d][s].qacceptn;
        vif.dev_qdeny[d][s]    = qdev[d][s].qdeny;
        vif.dev_qactive[d][s]  = qdev[d][s].qactive;
      end
      for (int k = 0; k < NUM_LGC_SEG; k++) vif.lgc_seg_ack[d][k] = lseg[d][k].ack;
      for (int k = 0; k < NUM_RAM_SEG; k++) vif.ram_seg_ack[d][k] = rseg[d][k].ack;
    end
    for (int b = 0; b < NUM_BRIDGE; b++) begin
      vif.brg_qacceptn[b] = brg[b].qacceptn;
      vif.brg_qdeny[b]    = brg[b].qdeny;
      vif.brg_qactive[b]  = brg[b].qactive;
    end
    for (int c = 0; c < NUM_CLK; c++) begin
      vif.clk_qacceptn[c] = cdev[c].qacceptn;
      vif.clk_qdeny[c]    = cdev[c].qdeny;
      vif.clk_qactive[c]  = cdev[c].qactive;
    end
    for (int p = 0; p < NUM_PLL; p++) vif.pll_lock[p] = pll[p].lock;
    for (int k = 0; k < NUM_DVFS; k++) vif.vreg_ack[k] = vreg[k].ack;
    for (int k = 0; k < NUM_SENSOR; k++) begin
      vif.ts_ack[k]  = ts[k].ack;
      vif.ts_data[k] = ts[k].data;
    end
  endfunction

  // One aon_clk cycle: every model sees the design's outputs, then the pins are driven.
  function void tick();
    for (int d = 0; d < NUM_PD; d++) begin
      for (int s = 0; s < NUM_SLOT; s++) begin
        pdev[d][s].tick(vif.dev_preq[d][s], vif.dev_pstate[d][s]);
        qdev[d][s].tick(vif.dev_qreqn[d][s]);
      end
      for (int k = 0; k < NUM_LGC_SEG; k++) lseg[d][k].tick(vif.lgc_seg_en[d][k]);
      for (int k = 0; k < NUM_RAM_SEG; k++) rseg[d][k].tick(vif.ram_seg_en[d][k]);
    end
    for (int b = 0; b < NUM_BRIDGE; b++) brg[b].tick(vif.brg_qreqn[b]);
    for (int c = 0; c < NUM_CLK; c++) cdev[c].tick(vif.clk_qreqn[c]);
    for (int p = 0; p < NUM_PLL; p++) pll[p].tick(vif.pll_en[p]);
    for (int k = 0; k < NUM_DVFS; k++) vreg[k].tick(vif.vreg_req[k]);
    for (int k = 0; k < NUM_SENSOR; k++) ts[k].tick(vif.ts_req[k]);
    drive();
  endfunction

  // ---- Bounded waits ------------------------------------------------------------------------
  // A wait of at most a known number of aon_clk cycles (env.wait_cycles, the tests' wait_until
  // and the helpers on them) is begun and ended here: while one is in progress the test makes
  // progress by that wait's own bound, and what it waits for names the test's hang in the
  // watchdogs' messages. what: "" for a wait that names nothing (a plain delay).
  function void wait_begin(string what = "");
    n_waiting++;
    if (what != "") waiting_for.push_back(what);
  endfunction

  function void wait_end(string what = "");
    if (n_waiting > 0) n_waiting--;
    if (what != "" && waiting_for.size() > 0) last_wait = waiting_for.pop_back();
  endfunction

  // What the test waits for now, for a watchdog's message
  function string wait_text();
    if (waiting_for.size() > 0) return {"waiting for ", waiting_for[$]};
    if (last_wait != "") return {"in the test's own code after ", last_wait};
    return "in the test's own code (no named wait ended yet)";
  endfunction

  // ---- Behaviour knobs for tests ------------------------------------------------------------
  function void set_dev_behaviour(int unsigned deny_pct, int unsigned lat_min,
                                  int unsigned lat_max);
    foreach (pdev[d, s]) begin
      pdev[d][s].deny_pct = deny_pct;
      pdev[d][s].lat_min  = lat_min;
      pdev[d][s].lat_max  = lat_max;
      qdev[d][s].deny_pct = deny_pct;
      qdev[d][s].lat_min  = lat_min;
      qdev[d][s].lat_max  = lat_max;
    end
  endfunction

  function void set_brg_behaviour(int unsigned deny_pct, int unsigned lat_min,
                                  int unsigned lat_max);
    foreach (brg[b]) begin
      brg[b].deny_pct = deny_pct;
      brg[b].lat_min  = lat_min;
      brg[b].lat_max  = lat_max;
    end
  endfunction

  function void set_clk_behaviour(int unsigned deny_pct, int unsigned lat_min, int unsigned lat_max,
                                  bit active_rand);
    foreach (cdev[c]) begin
      cdev[c].deny_pct    = deny_pct;
      cdev[c].lat_min     = lat_min;
      cdev[c].lat_max     = lat_max;
      cdev[c].active_rand = active_rand;
      cdev[c].active_val  = 1'b1;
    end
  endfunction

  function void set_seg_behaviour(int unsigned chg_min, int unsigned chg_max, int unsigned dis_min,
                                  int unsigned dis_max);
    foreach (lseg[d, k]) begin
      lseg[d][k].chg_min = chg_min;
      lseg[d][k].chg_max = chg_max;
      lseg[d][k].dis_min = dis_min;
      lseg[d][k].dis_max = dis_max;
    end
    foreach (rseg[d, k]) begin
      rseg[d][k].chg_min = chg_min;
      rseg[d][k].chg_max = chg_max;
      rseg[d][k].dis_min = dis_min;
      rseg[d][k].dis_max = dis_max;
    end
  endfunction
endclass
