// Dependency test: a child's ON raises its parents first; a parent's OFF waits for its child; a
// row write that makes a cycle (itself included) gets PSLVERR and leaves the table unchanged;
// reprogramming while transitions are in flight follows the specification (started
// transitions complete, the new table governs from then on, a newly added parent of an ON child
// is raised and the child is not forced down). The scoreboard checks the dependency rule at the
// pins every cycle.
class arp_test_dep extends arp_test_base;
  function new(arp_env env);
    super.new(env, "dep");
  endfunction

  task expect_dep(int unsigned c, logic [31:0] row, bit exp_refused, string what);
    bit e;
    dep(c, row, e);
    check(e == exp_refused, $sformatf("%s: PSLVERR %0b, expected %0b", what, e, exp_refused));
  endtask

  task read_rows();
    for (int d = 0; d < NUM_PD; d++) env.rd(env.regs.pd_addr(d, PD_DEP));
    env.rd(REG_DEP_STATUS);
    env.rd(REG_IRQ_RAW);
  endtask

  // Records of domain d closed since index from
  function int records_of(int unsigned d, int from);
    int n;
    n = 0;
    for (int i = from; i < env.mon.closed_q.size(); i++) if (env.mon.closed_q[i].d == d) n++;
    return n;
  endfunction

  task body();
    logic [31:0] v;
    int          mark;
    setup_default();
    // Chain 2 -> 1 -> 0 (child -> parent)
    expect_dep(1, 32'h1, 1'b0, "row 1 = {0}");
    expect_dep(2, 32'h2, 1'b0, "row 2 = {1}");
    // Cycles and self-dependencies are refused, table unchanged
    expect_dep(0, 32'h4, 1'b1, "row 0 = {2} closes a cycle");
    expect_dep(0, 32'h2, 1'b1, "row 0 = {1} closes a cycle");
    expect_dep(1, 32'h2, 1'b1, "row 1 = {1} is a self-dependency");
    expect_dep(0, 32'h1, 1'b1, "row 0 = {0} is a self-dependency");
    expect_dep(1, 32'h5, 1'b1, "row 1 = {0, 2} closes a cycle");
    read_rows();
    // A child's ON raises the whole chain, parents first
    req(2, 3);
    settle("child 2 ON raises 1 and 0");
    env.check_status();
    // The parent's OFF waits for its child
    req(0, 0);
    env.wait_cycles(600);
    check(env.mon.pin_on(0), "parent 0 left ON while its child needs it");
    env.read(env.regs.pd_addr(0, PD_STATUS), v, 1'b0);
    check(v[1:0] == 2'd3 && v[11:8] == 4'd1 && v[13] == 1'b1, $sformatf(
          "parent 0 waiting for OFF: PD_STATUS 0x%08h (expected ON, one request queued, raised)", v
          ));
    req(2, 0);
    settle("child OFF, then the chain follows its own targets");
    env.check_status();
    // Reprogramming in flight: child 2 ON, then drop parent 1 of 2 while 0 is being raised
    req(2, 3);
    while (env.mon.rec[0] == null && env.mon.settled[0] != 3) env.wait_cycles(1);
    if (env.mon.rec[0] != null || env.mon.rec[1] != null || env.mon.rec[2] != null)
      env.cov.hit_corner(5);
    expect_dep(2, 32'h0, 1'b0, "row 2 = {} in flight");
    settle("after removing a parent in flight");
    env.check_status();
    // Newly added parent of an ON child is raised; the child is not forced down
    mark = env.mon.closed_q.size();
    expect_dep(2, 32'h1, 1'b0, "row 2 = {0} while 2 is ON");
    settle("newly added parent raised");
    check(records_of(2, mark) == 0, "child 2 was forced to move when a parent was added");
    check(env.mon.pin_on(0), "new parent 0 not raised to ON");
    env.check_status();
    // Add a parent while the child's OFF is in flight, and while the new parent is going down
    req(2, 0);
    env.wait_cycles(3);
    if (env.mon.rec[2] != null) env.cov.hit_corner(5);
    expect_dep(2, 32'h2, 1'b0, "row 2 = {1} while 2 goes OFF");
    settle("after adding a parent in flight");
    env.check_status();
    read_rows();
    // Wider shapes where there are enough domains: two parents, a diamond, independent domains
    if (NUM_PD >= 8) begin
      expect_dep(4, 32'h0000_0008, 1'b0, "row 4 = {3}");
      expect_dep(5, 32'h0000_0008, 1'b0, "row 5 = {3}");
      expect_dep(6, 32'h0000_0030, 1'b0, "row 6 = {4, 5}");
      expect_dep(3, 32'h0000_0040, 1'b1, "row 3 = {6} closes a cycle through a diamond");
      expect_dep(7, 32'h0000_0071, 1'b0, "row 7 = {0, 4, 5, 6}");
      req(7, 3);
      for (int d = 8; d < NUM_PD; d++) req(d, 3);
      settle("diamond raised by 7, independent domains ON");
      env.check_status();
      for (int d = 3; d < NUM_PD; d++) req(d, 0);
      settle("all OFF");
      env.check_status();
    end
    read_rows();
  endtask
endclass
