// DVFS up and down (specification: DVFS controller, steps): from each point to higher and lower
// points of the table, the regulator raises the voltage before the frequency rises and lowers
// it after the frequency falls, seen at the pins (regulator handshakes, divider command, clock
// periods); the checker holds every clock period against the fastest point the rail allows; each
// transition ends with the done event and the status at the target.
class arp_test_dvfs_updown extends arp_pdt_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task pdt_body();
    int    seq [$];
    string got;
    string exp;
    for (int k = 0; k < NUM_DVFS; k++) dvfs_setup(k, 8'h10);
    // A walk over the table with rises and falls of one and of several points
    seq = '{NUM_OPP - 1, 1, NUM_OPP / 2, 0, 2, NUM_OPP - 2, NUM_OPP - 1, 0};
    for (int k = 0; k < NUM_DVFS; k++) begin
      int cur;
      cur = 0;
      foreach (seq[i]) begin
        int nxt;
        nxt = seq[i];
        dvfs_go(k, nxt, $sformatf("DVFS %0d to point %0d", k, nxt));
        got = steps(k);
        // Specification order: up: voltage then frequency; down: frequency then voltage
        if (nxt > cur) exp = $sformatf("V%0d F%0d", nxt, nxt);
        else if (nxt < cur) exp = $sformatf("F%0d V%0d", nxt, nxt);
        else exp = "";
        check(got == exp, $sformatf(
              "DVFS %0d from %0d to %0d: steps '%s', expected '%s'", k, cur, nxt, got, exp));
        chk.check_regs($sformatf("DVFS %0d at point %0d", k, nxt));
        cur = nxt;
      end
      dvfs_evt_clear(k, 2'b11);
    end
    // Every domain at once
    for (int k = 0; k < NUM_DVFS; k++) dvfs_req(k, NUM_OPP - 1 - k % NUM_OPP);
    for (int k = 0; k < NUM_DVFS; k++) wait_dvfs(k, 6000, "all domains together");
    chk.check_regs("all domains together");
  endtask
endclass
