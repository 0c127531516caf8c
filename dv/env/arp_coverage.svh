// Functional coverage of the top-level tests: mode pairs per domain, a deny at each chain
// position in both distributor modes, dependency shapes, inrush contention levels and the
// requirements' corner cases. Covergroups feed the simulator's coverage data file; the same
// points are counted here so that each test can print and write what it hit (the simulator's
// get_coverage() is not usable).
class arp_coverage;

  localparam int NUM_POS = NUM_SLOT + 1;  // device slots, then "a bridge slot"
  localparam int NUM_CORNER = 6;

  // Counters behind the covergroups
  int unsigned pair_hits[NUM_PD][4][4];
  int unsigned deny_hits[2][NUM_POS];
  int unsigned deny_partial[2];  // a deny after at least one other slot accepted
  int unsigned dep_parents[4];  // rows written with 0, 1, 2, 3+ parents
  int unsigned dep_depth[4];  // longest chain 1, 2, 3, 4+ domains
  int unsigned dep_refused_self;  // refused rows that name their own domain
  int unsigned dep_refused_cycle;  // refused rows with another parent that closes a cycle
  // Records from below ON that closed at ON and that the model never decided between a pair to ON
  // and a pair through ON denied in its down half (not counted as a pair)
  int unsigned pair_undecided;
  int unsigned inrush_lvl[5];  // charging weight: 0, <=25 %, <=50 %, <=75 %, <=100 % of budget
  int unsigned corner[NUM_CORNER];
  string corner_name[NUM_CORNER];
  // Security split: accesses by access class (arp_reg_model::cls_e, 1 RW to 5 CHECKED) and by
  // resource class (0 public, 1 secure only, 2 a secure resource's register, 3 a non-secure
  // resource's register, 4 split, 5 banked), each by world; violations by kind (0 read, 1 read
  // with PSLVERR, 2 posted write, 3 checked write, 4 checked write with PSLVERR, 5 a one in a
  // secure field of a split register, 6 a one in a secure-only source bit of IRQ_RAW); interrupt
  // sources seen pending on each line
  localparam int NUM_SEC_CLS = 6;
  localparam int NUM_SEC_RES = 6;
  localparam int NUM_SEC_VIOL = 7;
  localparam int NUM_SEC_SRC = 23;
  int unsigned sec_cls_hits [ NUM_SEC_CLS] [2];
  int unsigned sec_res_hits [ NUM_SEC_RES] [2];
  int unsigned sec_viol_hits[NUM_SEC_VIOL];
  int unsigned sec_irq_hits [ NUM_SEC_SRC] [2];
  int          cg_sec_cls;
  int          cg_sec_res;
  int          cg_sec_world;
  int          cg_sec_vk;
  int          cg_sec_src;

  int          cg_dom;
  int          cg_from;
  int          cg_to;
  int          cg_seqm;
  int          cg_pos;
  int          cg_lvl;
  int          cg_npar;
  int          cg_corner_i;
  // Cluster idle cover points (their own COVERAGE line)
  arp_cl_cov   clu_cov;
  // Wake-up timer and debug request cover points, counted by their models (their own COVERAGE
  // line): one-shot, periodic and late matches, a catch-up run, a LO read in the cycle after a
  // carry and a pair read across one, a match of a non-secure comparator, a mask bit dropped by
  // the attribute; debug requests rising on a domain in OFF, during an entry from ON, under
  // dynamic mode, a software request below ON under the hold, an acknowledge fall to the emergency
  arp_ref_wkup wk;
  arp_ref_dbg  dbg;
  // System state controller cover points, counted by its model (their own COVERAGE line)
  arp_ref_sys  sys_m;

  covergroup cg_pair;
    cp_dom: coverpoint cg_dom {bins d[] = {[0 : NUM_PD - 1]};}
    // Bin names carry the mode: f<from>, t<to> (0 OFF, 1 MEM_RET, 2 FULL_RET, 3 ON)
    cp_from: coverpoint cg_from {
      bins f[] = {[0 : 3]};
    }
    cp_to: coverpoint cg_to {bins t[] = {[0 : 3]};}
    x_pair: cross cp_dom, cp_from, cp_to;
  endgroup

  covergroup cg_deny;
    cp_seqm: coverpoint cg_seqm {bins expander = {0}; bins sequencer = {1};}
    // Chain position: device slots 0 to NUM_SLOT - 1, then NUM_SLOT for a bridge slot
    cp_pos: coverpoint cg_pos {
      bins p[] = {[0 : NUM_POS - 1]};
    }
    x_deny: cross cp_seqm, cp_pos;
  endgroup

  covergroup cg_dep;
    cp_npar: coverpoint cg_npar {bins n[] = {[0 : 3]};}
  endgroup

  covergroup cg_inrush;
    cp_lvl: coverpoint cg_lvl {bins l[] = {[0 : 4]};}
  endgroup

  covergroup cg_corner;
    cp_corner: coverpoint cg_corner_i {bins c[] = {[0 : NUM_CORNER - 1]};}
  endgroup

  // Bin names: k<access class>, r<resource class>, w<world> (0 secure, 1 non-secure)
  covergroup cg_sec_access;
    cp_sec_cls: coverpoint cg_sec_cls {bins k[] = {[1 : NUM_SEC_CLS - 1]};}
    cp_sec_res: coverpoint cg_sec_res {bins r[] = {[0 : NUM_SEC_RES - 1]};}
    cp_sec_world: coverpoint cg_sec_world {bins w[] = {[0 : 1]};}
    x_sec_cls: cross cp_sec_cls, cp_sec_world;
    x_sec_res: cross cp_sec_res, cp_sec_world;
  endgroup

  covergroup cg_sec_viol;
    cp_sec_viol: coverpoint cg_sec_vk {bins v[] = {[0 : NUM_SEC_VIOL - 1]};}
  endgroup

  // Bin names: s<source>, l<line> (0 irq_s_o, 1 irq_ns_o)
  covergroup cg_sec_irq;
    cp_sec_src: coverpoint cg_sec_src {bins s[] = {[0 : NUM_SEC_SRC - 1]};}
    cp_sec_line: coverpoint cg_sec_world {bins l[] = {[0 : 1]};}
    x_sec_irq: cross cp_sec_src, cp_sec_line;
  endgroup

  function new();
    cg_pair        = new();
    cg_deny        = new();
    cg_dep         = new();
    cg_inrush      = new();
    cg_corner      = new();
    cg_sec_access  = new();
    cg_sec_viol    = new();
    cg_sec_irq     = new();
    corner_name[0] = "wake in the cycle QACCEPTn falls";
    corner_name[1] = "deny after other devices accepted";
    corner_name[2] = "parent OFF and child ON requests in the same cycle";
    corner_name[3] = "critical thermal trip during a voltage raise";
    corner_name[4] = "PLL lock loss during a clock mux switch";
    corner_name[5] = "dependency reprogramming with transitions in flight";
    foreach (pair_hits[d, f, t]) pair_hits[d][f][t] = 0;
    foreach (deny_hits[m, p]) deny_hits[m][p] = 0;
    deny_partial = '{0, 0};
    foreach (dep_parents[i]) dep_parents[i] = 0;
    foreach (dep_depth[i]) dep_depth[i] = 0;
    foreach (inrush_lvl[i]) inrush_lvl[i] = 0;
    foreach (corner[i]) corner[i] = 0;
    foreach (sec_cls_hits[i, w]) sec_cls_hits[i][w] = 0;
    foreach (sec_res_hits[i, w]) sec_res_hits[i][w] = 0;
    foreach (sec_viol_hits[i]) sec_viol_hits[i] = 0;
    foreach (sec_irq_hits[i, w]) sec_irq_hits[i][w] = 0;
    dep_refused_self  = 0;
    dep_refused_cycle = 0;
    pair_undecided    = 0;
  endfunction

  function void sample_pair(int d, int f, int t);
    if (f < 0 || t < 0) return;
    pair_hits[d][f][t]++;
    cg_dom  = d;
    cg_from = f;
    cg_to   = t;
    cg_pair.sample();
  endfunction

  function void sample_deny(int d, bit seqm, int pos, int n_accepted);
    int p;
    p = (pos >= NUM_SLOT) ? NUM_SLOT : pos;
    if (p < 0) return;
    deny_hits[seqm][p]++;
    if (n_accepted > 0) begin
      deny_partial[seqm]++;
      hit_corner(1);
    end
    cg_seqm = seqm;
    cg_pos  = p;
    cg_deny.sample();
  endfunction

  function void sample_dep_row(int n_parents, int depth);
    cg_npar = (n_parents > 3) ? 3 : n_parents;
    dep_parents[cg_npar]++;
    dep_depth[(depth>4)?3 : (depth<1?0 : depth-1)]++;
    cg_dep.sample();
  endfunction

  function void sample_inrush(int unsigned charging, int unsigned budget);
    int l;
    if (budget == 0) return;
    if (charging == 0) l = 0;
    else if (charging * 4 <= budget) l = 1;
    else if (charging * 2 <= budget) l = 2;
    else if (charging * 4 <= budget * 3) l = 3;
    else l = 4;
    inrush_lvl[l]++;
    cg_lvl = l;
    cg_inrush.sample();
  endfunction

  function void sample_sec_access(int cls, int res, bit nonsec);
    if (cls < 1 || cls >= NUM_SEC_CLS || res < 0 || res >= NUM_SEC_RES) return;
    sec_cls_hits[cls][nonsec]++;
    sec_res_hits[res][nonsec]++;
    cg_sec_cls   = cls;
    cg_sec_res   = res;
    cg_sec_world = nonsec;
    cg_sec_access.sample();
  endfunction

  function void sample_sec_viol(int kind);
    if (kind < 0 || kind >= NUM_SEC_VIOL) return;
    sec_viol_hits[kind]++;
    cg_sec_vk = kind;
    cg_sec_viol.sample();
  endfunction

  // Source k seen pending in the bank of a line (nonsec: irq_ns_o).
  function void sample_sec_irq(int k, bit nonsec);
    if (k < 0 || k >= NUM_SEC_SRC) return;
    sec_irq_hits[k][nonsec]++;
    cg_sec_src   = k;
    cg_sec_world = nonsec;
    cg_sec_irq.sample();
  endfunction

  function void hit_corner(int i);
    corner[i]++;
    cg_corner_i = i;
    cg_corner.sample();
  endfunction

  // Summary lines: what was hit and what was not.
  function void report(string test, string path);
    int    fd;
    int    n_pair;
    int    n_pair_hit;
    string s;
    n_pair     = 0;
    n_pair_hit = 0;
    for (int d = 0; d < NUM_PD; d++) begin
      for (int f = 0; f < 4; f++) begin
        for (int t = 0; t < 4; t++) begin
          if (f == t) continue;
          n_pair++;
          if (pair_hits[d][f][t] > 0) n_pair_hit++;
        end
      end
    end
    fd = 0;
    if (path != "") fd = $fopen(path, "w");
    s = $sformatf(
        "COVERAGE %s mode pairs %0d/%0d (records to ON left undecided %0d)",
        test,
        n_pair_hit,
        n_pair,
        pair_undecided
    );
    $display("%s", s);
    if (fd != 0) $fdisplay(fd, "%s", s);
    for (int m = 0; m < 2; m++) begin
      s = $sformatf("COVERAGE %s deny %s positions:", test, m ? "sequencer" : "expander");
      for (int p = 0; p < NUM_POS; p++) s = {s, $sformatf(" %0d", deny_hits[m][p])};
      s = {s, $sformatf(" (after partial acceptance %0d)", deny_partial[m])};
      $display("%s", s);
      if (fd != 0) $fdisplay(fd, "%s", s);
    end
    s = $sformatf(
        {
          "COVERAGE %s dependency rows by parents 0/1/2/3+: %0d %0d %0d %0d; ",
          "depth 1/2/3/4+: %0d %0d %0d %0d; refused self %0d cycle %0d"
        },
        test,
        dep_parents[0],
        dep_parents[1],
        dep_parents[2],
        dep_parents[3],
        dep_depth[0],
        dep_depth[1],
        dep_depth[2],
        dep_depth[3],
        dep_refused_self,
        dep_refused_cycle
    );
    $display("%s", s);
    if (fd != 0) $fdisplay(fd, "%s", s);
    s = $sformatf(
        "COVERAGE %s inrush level cycles 0/25/50/75/100%%: %0d %0d %0d %0d %0d",
        test,
        inrush_lvl[0],
        inrush_lvl[1],
        inrush_lvl[2],
        inrush_lvl[3],
        inrush_lvl[4]
    );
    $display("%s", s);
    if (fd != 0) $fdisplay(fd, "%s", s);
    for (int i = 0; i < NUM_CORNER; i++) begin
      s = $sformatf("COVERAGE %s corner case \"%s\": %0d", test, corner_name[i], corner[i]);
      $display("%s", s);
      if (fd != 0) $fdisplay(fd, "%s", s);
    end
    s = $sformatf("COVERAGE %s security accesses by class secure/non-secure:", test);
    for (int i = 1; i < NUM_SEC_CLS; i++) begin
      s = {s, $sformatf(" %0d/%0d", sec_cls_hits[i][0], sec_cls_hits[i][1])};
    end
    s = {s, "; by resource:"};
    for (int i = 0; i < NUM_SEC_RES; i++) begin
      s = {s, $sformatf(" %0d/%0d", sec_res_hits[i][0], sec_res_hits[i][1])};
    end
    s = {s, "; violations by kind:"};
    for (int i = 0; i < NUM_SEC_VIOL; i++) s = {s, $sformatf(" %0d", sec_viol_hits[i])};
    $display("%s", s);
    if (fd != 0) $fdisplay(fd, "%s", s);
    s = $sformatf("COVERAGE %s interrupt sources on irq_s_o/irq_ns_o:", test);
    for (int k = 0; k < NUM_SEC_SRC; k++) begin
      s = {s, $sformatf(" %0d/%0d", sec_irq_hits[k][0], sec_irq_hits[k][1])};
    end
    $display("%s", s);
    if (fd != 0) $fdisplay(fd, "%s", s);
    if (clu_cov != null) begin
      s = clu_cov.line(test);
      $display("%s", s);
      if (fd != 0) $fdisplay(fd, "%s", s);
    end
    if (wk != null && dbg != null) begin
      s = $sformatf(
          "COVERAGE %s wkup oneshot %0d periodic %0d past %0d catchup %0d carry_read %0d %s",
          test,
          wk.c_oneshot,
          wk.c_periodic,
          wk.c_past,
          wk.c_catchup,
          wk.c_carry_read,
          $sformatf(
              "carry_pair %0d ns_match %0d attr_mask %0d; dbg off %0d entry %0d %s",
              wk.c_carry_pair,
              wk.c_ns_match,
              wk.c_attr_mask,
              dbg.c_off,
              dbg.c_entry,
              $sformatf(
                  "swoff %0d dyn %0d emerg %0d %s",
                  dbg.c_swoff,
                  dbg.c_dyn,
                  dbg.c_emerg,
                  $sformatf(
                      "sleep %0d sysentry %0d clu_dom %0d clu_mem %0d %s",
                      dbg.c_sleep,
                      dbg.c_sysentry,
                      dbg.c_clu_dom,
                      dbg.c_clu_mem,
                      $sformatf(
                          "fault %0d fault_in %0d fclr %0d", dbg.c_fault, dbg.c_fault_in, dbg.c_fclr
                      )
                  )
              )
          )
      );
      $display("%s", s);
      if (fd != 0) $fdisplay(fd, "%s", s);
    end
    if (sys_m != null) begin
      s = $sformatf("COVERAGE %s sys %s", test, sys_m.cov_line());
      $display("%s", s);
      if (fd != 0) $fdisplay(fd, "%s", s);
    end
    if (fd != 0) $fclose(fd);
  endfunction
endclass
