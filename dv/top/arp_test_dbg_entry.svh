// Debug power request during a domain's entry to OFF (specification: debug power requests,
// behaviour; system target of a policy unit: a transition in progress completes first, an entry
// that is not abortable completes and comes straight back when the target returns to ON): domain
// D ON in software mode with a long isolation step delay is requested OFF; while the entry is in
// progress at the pins the debug request rises. The entry completes (the OFF request completes
// DONE), the domain comes straight back ON under the hold and the acknowledge rises only then;
// after the request falls the domain returns to OFF (its software target). Cycle budget: 4,000
// cycles per transition.
class arp_test_dbg_entry extends arp_test_wkup_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task body();
    int unsigned d;
    d = NUM_PD - 1;
    wkdv_setup();
    set_step_delay(d, StepIso, 40);
    set_step_delay(d, StepLgcOff, 20);
    req(d, ModeOn);
    settle("domain ON");
    req(d, ModeOff);
    `ARP_WAIT_UNTIL(env.mon.rec[d] != null, 2000, "entry to OFF started at the pins")
    env.wait_cycles(4);
    check(env.mon.rec[d] != null, "entry to OFF over before the request (test error)");
    dbg_set(d, 1'b1);
    check(env.pmu_vif.dbg_ack[d] === 1'b0, "acknowledge high during the entry");
    wait_ack(d, 1'b1, 4000, "acknowledge after the entry completed and the domain came back");
    check(env.mon.pin_on(d), "acknowledge high while the domain is not ON at the pins");
    env.wait_cycles(200);
    dbg_set(d, 1'b0);
    wait_ack(d, 1'b0, 4, "acknowledge fall after the request fell");
    settle("request released: domain back to OFF");
    check(env.mon.settled[d] == ModeOff, "domain not back at OFF after the request fell");
    check(dbg.c_entry > 0, "the request did not rise during the entry (cover point)");
    env.check_status();
    wkdv_finish();
  endtask
endclass
