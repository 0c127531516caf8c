// Timeout path of the emergency's step 3 (specification: thermal manager, emergency sequence,
// timeout): started by a TH_TRIG write of the key (a wrong key is refused with PSLVERR); a
// masked domain whose device denies every OFF attempt never settles OFF, so thermtrip_o rises
// 16 x the trip timeout after the start, and TH_STATUS records the trip by timeout and the start
// by TH_TRIG.
class arp_test_emerg_timeout extends arp_pdt_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task pdt_body();
    int unsigned        d;
    int unsigned        n;
    int unsigned        to;
    logic        [31:0] v;
    d  = 2 * NUM_DVFS < NUM_PD ? 2 * NUM_DVFS : NUM_PD - 1;
    to = 100;
    for (int k = 0; k < NUM_DVFS; k++) dvfs_setup(k, 8'h10);
    req(d, 3);
    settle("masked domain ON");
    chk.uwr(chk.regs.th_addr(arp_pdt_regs::TH_EMG_MASK), 32'(1 << d));
    chk.uwr(chk.regs.th_addr(arp_pdt_regs::TH_EMG_TIMING), {16'd30, 16'(to)});
    for (int s = 0; s < NUM_SLOT; s++) begin
      env.drv.qdev[d][s].deny_pct = 100;
      env.drv.pdev[d][s].deny_pct = 100;
    end
    // A wrong key: PSLVERR, no emergency
    chk.uwr(chk.regs.th_addr(arp_pdt_regs::TH_TRIG), 32'h5AFE_0001, 1'b1);
    env.wait_cycles(100);
    check(env.pmu_vif.thermtrip === 1'b0, "wrong TH_TRIG key started the emergency");
    chk.urd(chk.regs.th_addr(arp_pdt_regs::TH_STATUS), v);
    check(v[9:8] == 2'd0, $sformatf("TH_STATUS 0x%08h after a wrong key", v));
    chk.uwr(chk.regs.th_addr(arp_pdt_regs::TH_TRIG), arp_pdt_regs::TH_TRIG_KEY);
    chk.therm.start_emergency(1'b1);
    n = 0;
    while (env.pmu_vif.thermtrip !== 1'b1 && n < 16 * to + 2000) begin
      env.wait_cycles(1);
      n++;
    end
    check(env.pmu_vif.thermtrip === 1'b1, "thermtrip_o did not rise");
    check(n >= 16 * to - 20 && n <= 16 * to + 20, $sformatf(
          "trip %0d cycles after the TH_TRIG write, expected 16 x %0d = %0d", n, to, 16 * to));
    check(env.mon.settled[d] != 0 || env.mon.rec[d] != null, "the denying domain reached OFF");
    chk.check_regs("tripped by timeout", 1'b0);
  endtask
endclass
