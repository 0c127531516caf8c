// The first lowering below the requested index (specification: energy counters and budget
// throttling, cycle behaviour of the budget throttle, rule 5 and the paragraph after the rules):
// DVFS domain 0 requests point 2 (of 16 on Phone, of 4 on Bring-up) with the throttle cap at the
// top; the first window over the budget takes the cap to max(floor, min(T, R) - 1) = 1, so the
// domain steps to point 1 in the window after the one that went over. On Phone the other DVFS
// domains request points 0 (the cap goes to the floor, 0), 5 and the top. A second window over
// the budget lowers each cap one point more; a release then raises it one point per window, and
// the domain returns to its requested point once the cap is above it. The DVFS domains' throttles
// run side by side: each domain's first decision is checked by its number from a mark taken
// before the enables, and the budgets are raised once every domain has made it, more than a
// window before any second decision.
class arp_test_energy_first extends arp_test_energy_base;
  localparam int unsigned WIN = 9;  // 512-cycle windows

  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  function int req_of(int unsigned k);
    case (k)
      0:       return 2;
      1:       return 0;
      2:       return 5;
      default: return NUM_OPP - 1;
    endcase
  endfunction

  task en_body();
    int exp[NUM_DVFS];
    int r;
    for (int k = 0; k < NUM_DVFS; k++) dvfs_setup(k, 8'h10);
    for (int d = 0; d < NUM_PD; d++) set_weights(d, 16'(700 + d), 16'(100), 16'(30), 16'(10), 0);
    for (int k = 0; k < NUM_DVFS; k++) begin
      dvfs_req(k, req_of(k));
      exp[k] = req_of(k);
    end
    for (int k = 0; k < NUM_DVFS; k++) expect_point(k, exp[k], 8000, "requested points");
    dec_mark();
    for (int k = 0; k < NUM_DVFS; k++) begin
      check(en.thr[k].T == NUM_OPP - 1, $sformatf(
            "DVFS %0d: throttle cap %0d before the first window", k, en.thr[k].T));
      env.wr(eb_addr(k, EB_BUDGET), 32'd1);
      eb_ctrl(k, 1'b1, WIN, 0, 1);
    end
    // First window over the budget of every domain; then the budgets above every window's energy
    wait_dec_all(1, "first window over the budget");
    for (int k = 0; k < NUM_DVFS; k++) begin
      env.wr(eb_addr(k, EB_BUDGET), 32'hFFFF_FFFF);
    end
    for (int k = 0; k < NUM_DVFS; k++) begin
      r      = req_of(k);
      exp[k] = (r > 0) ? r - 1 : 0;
      check_dec(k, 1, (exp[k] < NUM_OPP - 1) ? arp_en_thr::DEC_LOWERED : arp_en_thr::DEC_FLOOR,
                exp[k], $sformatf("first window over the budget, requested %0d", r));
      check(en.thr[k].T == exp[k], $sformatf(
            "DVFS %0d: throttle cap %0d after the first decision, expected %0d (a second one?)",
            k,
            en.thr[k].T,
            exp[k]
            ));
    end
    for (int k = 0; k < NUM_DVFS; k++) rd_eb(k);
    // The domain is slowed in the window after the one that went over
    for (int k = 0; k < NUM_DVFS; k++) expect_point(k, exp[k], 8000, "after the first lowering");
    // A second window over the budget: one point more
    dec_mark();
    for (int k = 0; k < NUM_DVFS; k++) env.wr(eb_addr(k, EB_BUDGET), 32'd1);
    wait_dec_all(2, "second window over the budget");
    for (int k = 0; k < NUM_DVFS; k++) rd_eb(k);
    for (int k = 0; k < NUM_DVFS; k++) begin
      env.wr(eb_addr(k, EB_BUDGET), 32'hFFFF_FFFF);
      env.wr(eb_addr(k, EB_RELEASE), 32'hFFFF_FFFF);
    end
    // Released: one point per window, back to the requested point once the cap is above it
    dec_mark();
    wait_dec_all(4, "release");
    for (int k = 0; k < NUM_DVFS; k++) begin
      rd_eb(k);
      exp[k] = req_of(k);
    end
    for (int k = 0; k < NUM_DVFS; k++) expect_point(k, exp[k], 8000, "released");
    rd_all("end of test");
  endtask

endclass
