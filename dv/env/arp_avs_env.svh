// Ring-oscillator monitor and busy-input models with the AVS and governor reference models:
// the models drive the monitor and busy pins from the start of the simulation (their own
// clocks); once started, the reference models follow every aon_clk cycle, 1 ns after the rising
// edge. The monitors' counts follow the rail of the regulator model of their DVFS domain.
class arp_avs_env;
  virtual arp_avs_intf vif;
  virtual arp_pmu_intf pmu_vif;
  arp_rosc_model       rosc    [NUM_DVFS] [NUM_ROSC];
  arp_busy_model       busy    [NUM_DVFS];
  arp_avs_cov          cov;
  arp_avs_ref          avs;
  arp_gov_ref          gov;
  longint              t;
  bit                  active;

  function new(virtual arp_avs_intf vif, virtual arp_pmu_intf pmu_vif, arp_pmu_driver drv);
    this.vif     = vif;
    this.pmu_vif = pmu_vif;
    cov          = new();
    avs          = new(vif, cov);
    gov          = new(vif, cov);
    for (int k = 0; k < NUM_DVFS; k++) begin
      for (int m = 0; m < NUM_ROSC; m++) begin
        rosc[k][m]      = new($sformatf("rosc%0d.%0d", k, m), k, m);
        rosc[k][m].vif  = vif;
        rosc[k][m].vreg = drv.vreg[k];
      end
      busy[k]     = new($sformatf("busy%0d", k), k);
      busy[k].vif = vif;
    end
    t      = 0;
    active = 1'b0;
  endfunction

  // The pin models run from time zero
  task run_models();
    for (int k = 0; k < NUM_DVFS; k++) begin
      for (int m = 0; m < NUM_ROSC; m++) begin
        automatic arp_rosc_model r = rosc[k][m];
        fork
          r.run();
        join_none
      end
      begin
        automatic arp_busy_model b = busy[k];
        fork
          b.run();
        join_none
      end
    end
  endtask

  // The reference models from now on (after a power-on reset)
  task start();
    avs.reset();
    gov.reset();
    t      = 0;
    active = 1'b1;
    fork
      forever begin
        @(posedge pmu_vif.aon_clk);
        #(1ns);
        if (pmu_vif.por_n !== 1'b1 || !active) continue;
        t++;
        avs.tick(t);
        gov.tick(t);
      end
    join_none
  endtask

  function int unsigned total_errors();
    return avs.n_errors + gov.n_errors;
  endfunction
endclass
