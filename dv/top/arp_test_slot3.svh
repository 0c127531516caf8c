// Slot type 3 in PD_SLOT (the specification's register section: "3 is written as absent (stored
// and read back as 0)"): every value 0 to 3 written to each slot field of a domain reads back as
// the value, 3 as 0; a slot written 3 acts absent: through OFF -> ON -> OFF of the domain (both
// distributor modes) its QREQn, PREQ and PSTATE pins do not move, while the other slots run their
// handshakes. Read-back is compared with the specification here (the register model of the
// environment stores what was written).
class arp_test_slot3 extends arp_test_dyn_base;
  function new(arp_env env);
    super.new(env, "slot3");
  endfunction

  task body();
    int unsigned        d;
    logic        [31:0] v;
    logic        [31:0] exp;
    logic        [31:0] rst;
    setup_default();
    d   = NUM_PD - 1;
    rst = env.regs.get_rw(env.regs.pd_addr(d, PdSlot));
    // Read-back of every value in every field
    for (int s = 0; s < NUM_SLOT; s++) begin
      for (int t = 0; t < 4; t++) begin
        logic [31:0] w;
        w           = rst;
        w[2*s+:2]   = 2'(t);
        exp         = w;
        exp[2*s+:2] = (t == 3) ? 2'd0 : 2'(t);
        env.wr(env.regs.pd_addr(d, PdSlot), w);
        env.read(env.regs.pd_addr(d, PdSlot), v, 1'b0);
        check(v == exp, $sformatf(
              "PD_SLOT slot %0d written %0d: read 0x%08h, expected 0x%08h", s, t, v, exp));
      end
    end
    // Every slot written 3 but the first: those act absent
    begin
      logic [31:0] w;
      w = rst;
      for (int s = 1; s < NUM_SLOT; s++) w[2*s+:2] = 2'd3;
      env.wr(env.regs.pd_addr(d, PdSlot), w);
      env.read(env.regs.pd_addr(d, PdSlot), v, 1'b0);
      exp = rst;
      for (int s = 1; s < NUM_SLOT; s++) exp[2*s+:2] = 2'd0;
      check(v == exp, $sformatf("PD_SLOT with slots 1 and up written 3: read 0x%08h", v));
    end
    for (int dm = 0; dm < 2; dm++) begin
      logic [NUM_SLOT-1:0]      qreqn0;
      logic [NUM_SLOT-1:0]      preq0;
      logic [NUM_SLOT-1:0][3:0] pstate0;
      int                       n_moves;
      int                       n_q0;
      set_ctrl(d, 1'b0, ModeOff, 8, dm[0]);
      qreqn0  = env.pmu_vif.dev_qreqn[d];
      preq0   = env.pmu_vif.dev_preq[d];
      pstate0 = env.pmu_vif.dev_pstate[d];
      n_moves = 0;
      n_q0    = 0;
      req(d, ModeOn);
      req(d, ModeOff);
      for (int n = 0; n < 3000; n++) begin
        env.wait_cycles(1);
        for (int s = 1; s < NUM_SLOT; s++) begin
          if (env.pmu_vif.dev_qreqn[d][s] !== qreqn0[s] || env.pmu_vif.dev_preq[d][s] !== preq0[s]
              || env.pmu_vif.dev_pstate[d][s] !== pstate0[s])
            n_moves++;
        end
        if (env.pmu_vif.dev_qreqn[d][0] !== qreqn0[0]) n_q0++;
        if (env.model.queues_empty() && env.mon.rec[d] == null && n > 100) break;
      end
      settle($sformatf("distributor mode %0d: OFF -> ON -> OFF", dm));
      check(n_moves == 0, $sformatf(
            "distributor mode %0d: a slot written 3 moved its pins in %0d cycles", dm, n_moves));
      check(n_q0 > 0, $sformatf("distributor mode %0d: slot 0 ran no handshake", dm));
    end
    env.wr(env.regs.pd_addr(d, PdSlot), rst);
    env.check_status();
  endtask
endclass
