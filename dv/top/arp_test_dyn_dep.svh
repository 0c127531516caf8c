// Dynamic mode with dependency raises (the specification's policy section: the effective target
// is ON while raise_i is high, otherwise the own target; the dependency matrix raises a parent of
// a child that needs ON): a dynamic child's activity raises its software-mode parent ON before it
// starts, and the parent returns to its own target OFF once the child has gone OFF after its
// hysteresis; a dynamic parent with no activity is raised ON by a software child's ON request,
// stays ON while the child is ON, and goes OFF when the child does; a chain of dynamic domains
// woken at the bottom raises every ancestor. The scoreboard checks the dependency rule at the
// pins every cycle.
class arp_test_dyn_dep extends arp_test_dyn_base;
  function new(arp_env env);
    super.new(env, "dyn_dep");
  endfunction

  task body();
    bit          e;
    int unsigned c;
    int unsigned p;
    int unsigned g;
    setup_default();
    all_inactive();
    g = 0;
    p = 1;
    c = 2;
    dep(c, 32'h1 << p, e);
    check(!e, "row c = {p} refused");
    // Dynamic child, software parent
    set_ctrl(c, 1'b1, ModeOff, 25);
    set_slot_act(c, 0, ModeOn);
    wait_mode(c, ModeOn, "dynamic child active");
    check(env.mon.pin_on(p), "parent not ON with its child ON");
    set_slot_act(c, 0, -1);
    wait_mode(c, ModeOff, "dynamic child idle");
    wait_mode(p, ModeOff, "parent back to its own target");
    // Dynamic parent, software child
    set_ctrl(c, 1'b0);
    dyn[c] = 1'b0;
    set_ctrl(p, 1'b1, ModeOff, 25);
    req(c, ModeOn);
    wait_mode(c, ModeOn, "software child ON");
    check(env.mon.pin_on(p), "dynamic parent not raised");
    env.wait_cycles(200);
    check(env.mon.pin_on(p), "dynamic parent left ON under its child");
    req(c, ModeOff);
    wait_mode(c, ModeOff, "software child OFF");
    wait_mode(p, ModeOff, "dynamic parent follows its own target");
    // A chain of dynamic domains: g <- p <- c, woken at c
    dep(p, 32'h1 << g, e);
    check(!e, "row p = {g} refused");
    set_ctrl(g, 1'b1, ModeOff, 9);
    set_ctrl(c, 1'b1, ModeOff, 9);
    set_slot_act(c, 0, ModeOn);
    wait_mode(c, ModeOn, "chain: child active");
    check(env.mon.pin_on(p) && env.mon.pin_on(g), "chain: an ancestor not ON");
    set_slot_act(c, 0, -1);
    for (int k = 0; k < 3; k++) wait_mode(k, ModeOff, "chain idle");
    settle("end");
    env.check_status();
  endtask
endclass
