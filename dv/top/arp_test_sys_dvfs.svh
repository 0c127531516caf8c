// A row's DVFS points under a thermal cap (specification: system power-state controller section,
// "Overview" and "DVFS domains"; DVFS controller, effective target; thermal manager, caps): every
// load of a row sends each DVFS domain the row names its point on the software request path, so
// the controllers apply the caps as for a software request (effective point min(requested, cap)).
// Sensor 0 caps every DVFS domain. With the hot cap in force a row moves the even DVFS domains to
// the top point: they stop at the hot cap, the odd ones (not in the row) stay; the cap relaxed to
// warm: the row's request is still in force, the domains rise to the warm cap; a row that names
// no DVFS domain moves none; a point at or above NUM_OPP (Bring-up) is not requested; a row below
// the caps is followed; the caps released: the row's point stays. The DVFS requests of every load
// come from the system state model, handed to the DVFS reference model as software requests; the
// points reached, DVFS_STATUS (requested, effective, capped) and the controller's events and
// registers are compared with the models.
class arp_test_sys_dvfs extends arp_pdt_base;
  localparam int unsigned MoveMax = 4000;  // a move of no power domain, then the DVFS steps

  int unsigned n_fwd;  // DVFS requests of the system state model handed to the DVFS model

  function new(arp_env env);
    super.new(env, "sys_dvfs");
    n_fwd = 0;
  endfunction

  // Hands every DVFS request of a load to the DVFS reference model in the cycle the system state
  // model decides it (a software request of that point).
  task forward_requests();
    forever begin
      env.wait_cycles(1);
      while (env.model.sys.dv_k.size() > 0) begin
        int k;
        int i;
        k = env.model.sys.dv_k.pop_front();
        i = env.model.sys.dv_opp.pop_front();
        void'(env.model.sys.dv_t.pop_front());
        chk.dvfs.set_req(k, i);
        n_fwd++;
      end
    end
  endtask

  // Row r: no power domain, the DVFS domains of dmask at point opp[k], wake row 0.
  task dvfs_row(int r, logic [3:0] dmask, int opp[NUM_DVFS]);
    logic [31:0] o;
    o = '0;
    for (int k = 0; k < NUM_DVFS; k++) o[4*k+:4] = 4'(opp[k]);
    env.wr(sys_row_reg(r, SYS_ROW_MASK), 32'h0);
    env.wr(sys_row_reg(r, SYS_ROW_CFG), {20'd0, dmask, 8'd0});
    env.wr(sys_row_reg(r, SYS_ROW_OPP), o);
  endtask

  // A software move to row r, done in the system state model, its events cleared.
  task move(int r, string what);
    logic [31:0] v;
    env.wr(sys_reg(SYS_CMD), 32'(r));
    env.read(REG_ID, v);  // the command has arrived
    `ARP_WAIT_UNTIL(env.model.sys.st == arp_ref_sys::ST_IDLE && env.model.sys.quiet(), MoveMax, {
                    what, ": the move to the row done"})
    env.rd(sys_reg(SYS_STATUS));
    env.rd(sys_reg(SYS_EVT));
    env.wr(sys_reg(SYS_EVT), 32'hF);
    env.wr(REG_IRQ_RAW, 32'h1 << IRQ_SYS);
  endtask

  task expect_points(int exp[NUM_DVFS], string what);
    for (int k = 0; k < NUM_DVFS; k++) begin
      wait_dvfs(k, 8000, what);
      check(chk.dvfs.freq[k] == exp[k] && chk.dvfs.volt[k] == exp[k], $sformatf(
            "%s: DVFS %0d at point %0d/%0d, expected %0d (min(the row's point, cap))",
            what,
            k,
            chk.dvfs.volt[k],
            chk.dvfs.freq[k],
            exp[k]
            ));
    end
  endtask

  task pdt_body();
    logic        [31:0] map;
    logic        [ 3:0] even;
    int                 exp                                                       [NUM_DVFS];
    int                 opp                                                       [NUM_DVFS];
    int                 wc;
    int                 hc;
    int unsigned        n_exp;  // DVFS requests the rows give (independent count)
    fork
      forward_requests();
    join_none
    for (int k = 0; k < NUM_DVFS; k++) dvfs_setup(k, 8'h10);
    therm_setup(8'h00, 0, 50, 400, 300, 500, 600, 1000);
    map = 32'((1 << NUM_DVFS) - 1);  // sensor 0 caps every DVFS domain
    th_map(map);
    wc = NUM_OPP - 2;
    hc = 1;
    for (int k = 0; k < NUM_DVFS; k++) th_cap(k, wc, hc);
    th_ctrl(8'h01, 0);
    for (int k = 0; k < NUM_DVFS; k++) dvfs_req(k, 0);
    for (int k = 0; k < NUM_DVFS; k++) exp[k] = 0;
    expect_points(exp, "software point 0");
    env.drv.ts[0].set_temp(650);
    env.wait_cycles(200);
    expect_points(exp, "sensor 0 hot");
    chk.check_regs("hot cap, point 0");
    // Row 1: the even DVFS domains to the top point, above the hot cap
    even = '0;
    for (int k = 0; k < NUM_DVFS; k += 2) even[k] = 1'b1;
    for (int k = 0; k < NUM_DVFS; k++) opp[k] = NUM_OPP - 1;
    dvfs_row(1, even, opp);
    n_exp = $countones(even);
    move(1, "row 1 above the hot cap");
    for (int k = 0; k < NUM_DVFS; k++) exp[k] = even[k] ? hc : 0;
    expect_points(exp, "row 1 under the hot cap");
    for (int k = 0; k < NUM_DVFS; k++) begin
      check(chk.dvfs.req[k] == (even[k] ? NUM_OPP - 1 : 0), $sformatf(
            "row 1: DVFS %0d requested %0d in the models, %0d given",
            k,
            chk.dvfs.req[k],
            even[k] ? NUM_OPP - 1 : 0
            ));
    end
    chk.check_regs("row 1 under the hot cap");
    // Warm: the row's request is the one in force, the domains rise to the warm cap
    env.drv.ts[0].set_temp(520);
    env.wait_cycles(200);
    for (int k = 0; k < NUM_DVFS; k++) exp[k] = even[k] ? wc : 0;
    expect_points(exp, "row 1 under the warm cap");
    chk.check_regs("row 1 under the warm cap");
    // Row 0 names no DVFS domain (its points 0): nothing is requested, every domain stays
    for (int k = 0; k < NUM_DVFS; k++) opp[k] = 0;
    dvfs_row(0, 4'h0, opp);
    move(0, "row 0 without DVFS domains");
    expect_points(exp, "row 0 without DVFS domains: no request");
    // A point at or above NUM_OPP is not requested (only where the 4-bit field can hold one)
    if (NUM_OPP < 16) begin
      for (int k = 0; k < NUM_DVFS; k++) opp[k] = NUM_OPP;
      dvfs_row(2, 4'hF, opp);
      move(2, "row 2 past the table");
      expect_points(exp, "row 2 past the table: no request");
      chk.check_regs("row 2 past the table");
    end
    // Row 3: every DVFS domain to point 1, below both caps
    for (int k = 0; k < NUM_DVFS; k++) opp[k] = 1;
    dvfs_row(3, 4'(map), opp);
    n_exp += NUM_DVFS;
    move(3, "row 3 below the caps");
    for (int k = 0; k < NUM_DVFS; k++) exp[k] = 1;
    expect_points(exp, "row 3 below the caps");
    // Caps released: the row's point stays
    env.drv.ts[0].set_temp(300);
    env.wait_cycles(200);
    expect_points(exp, "caps released");
    chk.check_regs("caps released");
    check(n_fwd == n_exp && env.model.sys.n_dv_req == n_exp, $sformatf(
          "DVFS requests of the rows: %0d handed on (%0d in the system model), %0d %s",
          n_fwd,
          env.model.sys.n_dv_req,
          n_exp,
          "given by the rows"
          ));
  endtask
endclass
