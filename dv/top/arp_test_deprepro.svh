// The requirements' corner case "dependency reprogramming while transitions are in flight", as a
// directed test. The specification (units_power, dependency matrix): transitions already started
// complete; the new table governs every decision from the cycle after the write is accepted; a
// newly added parent of a domain that is ON is raised, and the child is not forced down; a row
// that would make a cycle is refused (PSLVERR) and changes nothing. Slow switch segments (20 to
// 30 cycles each) keep every transition open long enough for a row write to land inside it,
// after its first switch step. Cases, with domains a = 0, b = 1, c = 2:
// 1. c going up (no parents): row c = {a} -> c ends ON, not forced down; a is raised to ON; row
//    c = {} -> a returns to its own target OFF.
// 2. c going up under a (row c = {a}), a's request for OFF waiting: row c = {} -> a goes OFF at
//    once (its child no longer holds it) while c completes ON.
// 3. Refused rows while c and its parent a move: a = {c} (cycle), c = {c} (itself), b = {b}:
//    PSLVERR each, table unchanged, transitions complete.
// 4. a going down (ON -> OFF), then row c = {a} and c's request for ON: a completes OFF, is raised
//    back ON, and c starts only after a is ON.
// 5. a being raised by c (row c = {a}, a mid-way up): row c = {a, b} adds b, which is raised; c
//    reaches ON only after both.
// The scoreboard checks the dependency rule at the pins every cycle (a newly added parent of a
// child that is ON is exempt until it is ON), every transition against the model, and the
// settled state; a settle timeout or an open record past its bound fails the test (no hang).
class arp_test_deprepro extends arp_test_base;
  localparam logic [15:0] RegDepStatus = 16'h0054;
  localparam int unsigned PdDep = 'h1C;

  function new(arp_env env);
    super.new(env, "deprepro");
  endfunction

  // Waits until d is in a transition that has made its first switch step.
  task wait_mid(int unsigned d, string what);
    int unsigned n;
    n = 0;
    while (!(env.mon.rec[d] != null && env.mon.rec[d].tuples.size() > 0) && n < 4000) begin
      env.wait_cycles(1);
      n++;
    end
    check(env.mon.rec[d] != null, {what, ": no transition in flight"});
    env.cov.hit_corner(5);
  endtask

  task expect_dep(int unsigned c, logic [31:0] row, bit exp_refused, string what);
    bit e;
    dep(c, row, e);
    check(e == exp_refused, $sformatf("%s: PSLVERR %0b, expected %0b", what, e, exp_refused));
  endtask

  function int records_of(int unsigned d, int from);
    int n;
    n = 0;
    for (int i = from; i < env.mon.closed_q.size(); i++) if (env.mon.closed_q[i].d == d) n++;
    return n;
  endfunction

  task body();
    int unsigned        a;
    int unsigned        b;
    int unsigned        c;
    int                 mark;
    logic        [31:0] v;
    setup_default();
    env.drv.set_seg_behaviour(20, 30, 2, 6);
    a = 0;
    b = 1;
    c = 2;
    // 1. A parent added while the child goes up
    req(c, 3);
    wait_mid(c, "case 1");
    mark = env.mon.closed_q.size();
    expect_dep(c, 32'h1 << a, 1'b0, "case 1: row c = {a} while c goes up");
    settle("case 1: child ON, new parent raised");
    check(records_of(c, mark) == 1 && env.mon.pin_on(c),
          "case 1: child not ON after one transition");
    check(env.mon.pin_on(a), "case 1: new parent not raised");
    expect_dep(c, 32'h0, 1'b0, "case 1: row c = {}");
    settle("case 1: parent back to OFF");
    env.check_status();
    req(c, 0);
    settle("case 1: child OFF");
    // 2. The parent's OFF waits; the row is removed while the child goes up
    expect_dep(c, 32'h1 << a, 1'b0, "case 2: row c = {a}");
    req(a, 3);
    settle("case 2: parent ON");
    req(c, 3);
    wait_mid(c, "case 2");
    req(a, 0);
    env.wait_cycles(20);
    check(env.mon.rec[a] == null && env.mon.pin_on(a), "case 2: parent left ON under its child");
    expect_dep(c, 32'h0, 1'b0, "case 2: row c = {} while c goes up and a waits");
    settle("case 2: parent OFF, child ON");
    env.check_status();
    req(c, 0);
    settle("case 2: child OFF");
    // 3. Refused rows while transitions are in flight
    expect_dep(c, 32'h1 << a, 1'b0, "case 3: row c = {a}");
    req(c, 3);
    wait_mid(a, "case 3");
    expect_dep(a, 32'h1 << c, 1'b1, "case 3: row a = {c} closes a cycle");
    expect_dep(c, 32'h1 << c, 1'b1, "case 3: row c = {c}");
    expect_dep(b, 32'h1 << b, 1'b1, "case 3: row b = {b}");
    env.rd(env.regs.pd_addr(a, PdDep));
    env.rd(env.regs.pd_addr(c, PdDep));
    env.rd(RegDepStatus);
    settle("case 3: after refused rows");
    env.check_status();
    req(c, 0);
    settle("case 3: child OFF");
    expect_dep(c, 32'h0, 1'b0, "case 3: row c = {}");
    // 4. A parent going down gets a child that needs it
    req(a, 3);
    settle("case 4: a ON");
    req(a, 0);
    wait_mid(a, "case 4");
    expect_dep(c, 32'h1 << a, 1'b0, "case 4: row c = {a} while a goes down");
    req(c, 3);
    settle("case 4: a back ON under c");
    check(env.mon.pin_on(a) && env.mon.pin_on(c), "case 4: a and c not ON");
    env.check_status();
    req(c, 0);
    settle("case 4: c OFF, a follows its own target OFF");
    // 5. A second parent added while the first is being raised
    req(c, 3);
    wait_mid(a, "case 5");
    expect_dep(c, (32'h1 << a) | (32'h1 << b), 1'b0, "case 5: row c = {a, b} while a goes up");
    settle("case 5: both parents raised, child ON");
    check(env.mon.pin_on(a) && env.mon.pin_on(b) && env.mon.pin_on(c), "case 5: not all ON");
    env.check_status();
    req(c, 0);
    settle("case 5: all OFF");
    expect_dep(c, 32'h0, 1'b0, "case 5: row c = {}");
    // DEP_STATUS after the closure recompute of that write (NUM_PD cycles) has finished
    env.wait_cycles(2 * NUM_PD + 10);
    env.read(RegDepStatus, v);
    env.check_status();
  endtask
endclass
