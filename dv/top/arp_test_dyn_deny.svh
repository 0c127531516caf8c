// Dynamic mode, a deny (the specification's policy section: a denial rolls back to the old mode;
// in dynamic mode a deny restarts the hysteresis count instead of retrying at once): a domain ON
// by activity goes idle while one device denies every entry. Each attempt must be denied and
// rolled back (the domain stays ON, its devices exited, result DENIED), and the next attempt must
// come no sooner than the hysteresis after the deny, and not much later (bounded retry, no
// livelock); once the device accepts again the domain goes OFF. Both distributor modes; the
// denying slot is the last of the chain.
class arp_test_dyn_deny extends arp_test_dyn_base;
  localparam int unsigned Hyst = 30;
  localparam int unsigned NDeny = 3;

  function new(arp_env env);
    super.new(env, "dyn_deny");
  endfunction

  // An entry request at slot s of d: Q-Channel QREQn low, or P-Channel PREQ high with a PSTATE
  // below ON (1 while requested).
  function logic req_lvl(int unsigned d, int unsigned s, bit pch);
    if (pch) return env.pmu_vif.dev_preq[d][s] && env.pmu_vif.dev_pstate[d][s] != 4'h8;
    return !env.pmu_vif.dev_qreqn[d][s];
  endfunction

  function logic deny_lvl(int unsigned d, int unsigned s, bit pch);
    return pch ? env.pmu_vif.dev_pdeny[d][s] : env.pmu_vif.dev_qdeny[d][s];
  endfunction

  task body();
    int unsigned d;
    int unsigned sd;
    setup_default();
    all_inactive();
    d = NUM_PD - 1;
    for (int run = 0; run < 4; run++) begin
      longint t_deny[$];
      longint t_try [$];
      int     dm;
      bit     pch;
      dm  = run % 2;
      pch = (run >= 2);
      // the last slot of the kind (even slots are Q-Channel at reset, odd P-Channel)
      sd  = pch ? NUM_SLOT - 1 : NUM_SLOT - 2;
      set_ctrl(d, 1'b1, ModeOff, Hyst, dm[0]);
      set_slot_act(d, 0, ModeOn);
      wait_mode(d, ModeOn, "active");
      if (pch) env.drv.pdev[d][sd].deny_pct = 100;
      else env.drv.qdev[d][sd].deny_pct = 100;
      set_slot_act(d, 0, -1);
      // Watch the entry attempts at the denying slot and its denies (pins sampled after each
      // rising edge of aon_clk); the device accepts again from the NDeny-th deny on
      begin
        logic   qreqn_prev;
        logic   qdeny_prev;
        longint n;
        qreqn_prev = req_lvl(d, sd, pch);
        qdeny_prev = deny_lvl(d, sd, pch);
        n          = 0;
        while (t_try.size() < NDeny + 1 && n < 40 * Hyst * NDeny) begin
          @(posedge env.pmu_vif.aon_clk);
          #1ps;
          n++;
          if (req_lvl(d, sd, pch) === 1'b1 && qreqn_prev !== 1'b1) t_try.push_back(n);
          if (deny_lvl(d, sd, pch) === 1'b1 && qdeny_prev !== 1'b1) begin
            t_deny.push_back(n);
            if (t_deny.size() == NDeny) begin
              env.drv.qdev[d][sd].deny_pct = 0;
              env.drv.pdev[d][sd].deny_pct = 0;
            end
          end
          qreqn_prev = req_lvl(d, sd, pch);
          qdeny_prev = deny_lvl(d, sd, pch);
        end
      end
      check(t_deny.size() == NDeny && t_try.size() == NDeny + 1, $sformatf(
            "mode %0d, P-Channel %0b: %0d entry attempts and %0d denies, expected %0d and %0d",
            dm,
            pch,
            t_try.size(),
            t_deny.size(),
            NDeny + 1,
            NDeny
            ));
      env.drv.qdev[d][sd].deny_pct = 0;
      env.drv.pdev[d][sd].deny_pct = 0;
      // Between a deny and the next attempt: at least the hysteresis, at most the hysteresis plus
      // the rollback (device exit) and the decision path
      for (int i = 1; i < t_try.size() && i <= t_deny.size(); i++) begin
        longint gap;
        gap = t_try[i] - t_deny[i-1];
        $display(
            "DYN %s distributor mode %0d, P-Channel %0b: retry %0d came %0d cycles after the deny",
            CFG_NAME, dm, pch, i, gap);
        check(gap > Hyst && gap < Hyst + 80, $sformatf(
              "distributor mode %0d: retry %0d came %0d cycles after the deny (hysteresis %0d)",
              dm,
              i,
              gap,
              Hyst
              ));
      end
      wait_mode(d, ModeOff, "device accepts again");
      env.check_status();
    end
    settle("end");
  endtask
endclass
