// The wake-up timer test: reset, a timestamp jump to just below a carry of the low half, then
// random register traffic of the range for `cycles` cycles (programming of comparators with values
// in the past, near and far, one-shot and periodic with short and long intervals, writes of any
// register also while a comparator is enabled, event clears, reads of every register and of both
// timestamp pairs, with reads placed around every carry) and attribute changes, while every
// cycle's outputs, read data and comparator registers are compared with the model. Knobs by
// +test=: rand (the mix), periodic (periodic comparators with intervals 0 to 3, catch-up runs),
// past (values mostly in the past).
class wkup_test;
  virtual wkup_if        vif;
  int unsigned           ncmp;
  int unsigned           npd;
  string                 tname;
  wkup_model             m;
  int unsigned           cycles        = 30000;
  int unsigned           errors        = 0;
  int unsigned           n_reads       = 0;
  int unsigned           n_writes      = 0;
  int unsigned           n_clr_set     = 0;  // event clears in the cycle of the event
  int unsigned           cyc           = 0;  // cycles since the reset's release
  // Pending accesses of a sequence: {wr, addr, strb, wdata}
  bit             [ 0:0] q_wr     [$];
  bit             [ 9:0] q_addr   [$];
  bit             [ 3:0] q_strb   [$];
  bit             [31:0] q_wdata  [$];
  bit             [ 7:0] cns;
  bit             [31:0] pns;

  function new(virtual wkup_if vif, int unsigned ncmp, int unsigned npd, string tname);
    this.vif   = vif;
    this.ncmp  = ncmp;
    this.npd   = npd;
    this.tname = tname;
    m          = new(ncmp, npd);
  endfunction

  function void push(bit wr, bit [9:0] a, bit [3:0] strb, bit [31:0] wd);
    q_wr.push_back(wr);
    q_addr.push_back(a);
    q_strb.push_back(strb);
    q_wdata.push_back(wd);
  endfunction

  function bit [9:0] cmp_addr(int j, bit [4:0] off);
    return 10'(10'h040 + 10'h020 * j + off);
  endfunction

  // A value relative to the timestamp: in the past, near or far ahead, by the test's knob
  function bit [63:0] pick_val();
    int r;
    r = $urandom_range(99);
    if (tname == "past") r = (r < 70) ? 0 : r;
    if (r < 25) return m.ts - 64'($urandom_range(300, 1));
    if (r < 70) return m.ts + 64'($urandom_range(40));
    return m.ts + 64'($urandom_range(3000, 40));
  endfunction

  function bit [31:0] pick_ival();
    int r;
    r = $urandom_range(99);
    if (tname == "periodic" || r < 40) return 32'($urandom_range(3));
    if (r < 80) return 32'($urandom_range(60, 4));
    return 32'($urandom_range(900, 61));
  endfunction

  // Program comparator j: disable, value, interval, mask, then enable (one-shot or periodic)
  function void prog_cmp(int j);
    bit [63:0] v;
    bit        p;
    v = pick_val();
    p = (tname == "periodic") ? ($urandom_range(9) != 0) : $urandom_range(1);
    push(1, cmp_addr(j, 5'h00), 4'hF, 32'h0);
    push(1, cmp_addr(j, 5'h04), 4'hF, v[31:0]);
    push(1, cmp_addr(j, 5'h08), 4'hF, v[63:32]);
    push(1, cmp_addr(j, 5'h0C), 4'hF, pick_ival());
    push(1, cmp_addr(j, 5'h10), 4'hF, $urandom());
    push(1, cmp_addr(j, 5'h00), 4'hF, {30'd0, p, 1'b1});
  endfunction

  // A random mapped address (reads) or writable address (writes)
  function bit [9:0] rand_addr(bit wr);
    int j;
    if (!wr && $urandom_range(4) == 0) return 10'(4 * $urandom_range(3));
    j = $urandom_range(ncmp - 1);
    return cmp_addr(j, 5'(4 * $urandom_range(5)));
  endfunction

  function void choose();
    int r;
    int j;
    // Reads of a timestamp pair placed around every carry of the low half
    if (m.ts[31:0] >= 32'hFFFF_FFFD || m.ts[31:0] <= 32'h1) begin
      bit ns;
      ns = $urandom_range(1);
      push(0, ns ? 10'h008 : 10'h000, 4'h0, 0);
      push(0, ns ? 10'h00C : 10'h004, 4'h0, 0);
      return;
    end
    r = $urandom_range(99);
    j = $urandom_range(ncmp - 1);
    if (r < 12) begin
      prog_cmp(j);
    end else if (r < 27) begin
      bit [ 9:0] a;
      bit [31:0] wd;
      a  = rand_addr(1);
      wd = $urandom();
      // Value words near the timestamp, so that writes into an enabled comparator hit
      if (a[4:0] == 5'h04) wd = pick_val() >> 0;
      if (a[4:0] == 5'h08) wd = 32'(pick_val() >> 32);
      push(1, a, 4'($urandom()), wd);
    end else if (r < 47) begin
      push(0, rand_addr(0), 4'h0, 0);
    end else if (r < 55) begin
      bit ns;
      ns = $urandom_range(1);
      push(0, ns ? 10'h008 : 10'h000, 4'h0, 0);
      repeat ($urandom_range(2)) push(0, rand_addr(0), 4'h0, 0);
      push(0, ns ? 10'h00C : 10'h004, 4'h0, 0);
    end else if (r < 63) begin
      push(1, cmp_addr(j, 5'h14), 4'($urandom()), $urandom());
    end
  endfunction

  function void check();
    bit [63:0] ts;
    ts = {vif.ts_hi, vif.ts_lo};
    if (ts !== m.ts) err($sformatf("timestamp 0x%016h, model 0x%016h", ts, m.ts));
    for (int j = 0; j < ncmp; j++) begin
      if (vif.match[j] !== m.match[j])
        err($sformatf("comparator %0d match %b, model %b", j, vif.match[j], m.match[j]));
      if (vif.late[j] !== m.late[j])
        err($sformatf("comparator %0d late %b, model %b", j, vif.late[j], m.late[j]));
      if (vif.rsp.evt[j] !== m.match[j])
        err($sformatf("comparator %0d event bit %b, model %b", j, vif.rsp.evt[j], m.match[j]));
      if (vif.cfg[j].en !== m.en[j] || vif.cfg[j].periodic !== m.per[j] ||
          vif.cfg[j].val !== m.val[j] || vif.cfg[j].ival !== m.ival[j] ||
          vif.cfg[j].mask !== 32'(m.mask[j]) || vif.cfg[j].ns !== cns[j])
        err($sformatf(
            "comparator %0d registers en %b per %b val %h ival %h mask %h, model %b %b %h %h %h",
            j,
            vif.cfg[j].en,
            vif.cfg[j].periodic,
            vif.cfg[j].val,
            vif.cfg[j].ival,
            vif.cfg[j].mask,
            m.en[j],
            m.per[j],
            m.val[j],
            m.ival[j],
            m.mask[j]
            ));
    end
    if ((vif.rsp.evt >> ncmp) !== '0) err("event bits past NUM_WKUP_CMP set");
    if (vif.wake !== m.wake) err($sformatf("wake %h, model %h", vif.wake, m.wake));
    if (vif.rsp.rdata !== m.rdata)
      err($sformatf("read data 0x%08h, model 0x%08h", vif.rsp.rdata, m.rdata));
  endfunction

  function void err(string s);
    errors++;
    if (errors <= 20) $error("%s: cycle %0d (timestamp 0x%016h): %s", tname, cyc, m.ts, s);
  endfunction

  task run();
    bit        wr;
    bit        rd;
    bit [ 9:0] a;
    bit [ 3:0] strb;
    bit [31:0] wd;
    vif.rst_n    = 1'b0;
    vif.req      = '0;
    vif.cmp_ns   = '0;
    vif.pd_ns    = '0;
    vif.jump_req = 1'b0;
    vif.jump_to  = '0;
    cns          = '0;
    pns          = '0;
    repeat (5) @(negedge vif.clk);
    vif.rst_n = 1'b1;
    for (int unsigned t = 0; t < cycles; t++) begin
      cyc = t;
      // The jump: the counter just below a carry of the low half, the high half random
      if (t == 3) begin
        bit [63:0] to;
        to           = {$urandom(), 32'hFFFF_FFFF - 32'($urandom_range(4000, 200))};
        vif.jump_to  = to;
        vif.jump_req = 1'b1;
        fork
          wait (vif.jump_done);
          begin
            #4;
            $fatal(1, "%s: watchdog: the bench did not serve the timestamp jump", tname);
          end
        join_any
        disable fork;
        m.jump(to);
      end
      check();
      // Attribute changes (the security split's registers, driven directly here)
      if ($urandom_range(299) == 0) begin
        cns = 8'($urandom());
        pns = $urandom();
      end
      wr   = 0;
      rd   = 0;
      a    = 0;
      strb = 0;
      wd   = 0;
      if (q_wr.size() == 0 && $urandom_range(2) == 0) choose();
      if (m.ts[31:0] == 32'h0) begin
        // The low word's read in the cycle after the carry of the low half (the high half
        // still lags by the carry), its high word next, ahead of the pending sequence
        bit ns;
        ns = $urandom_range(1);
        rd = 1;
        a  = ns ? 10'h008 : 10'h000;
        q_wr.push_front(0);
        q_addr.push_front(ns ? 10'h00C : 10'h004);
        q_strb.push_front(4'h0);
        q_wdata.push_front(0);
        n_reads++;
      end else if (m.match != '0 && $urandom_range(3) == 0) begin
        // A clear of WK_EVT_j in the cycle its match sets it (the set wins), read back next
        int j;
        do j = $urandom_range(ncmp - 1); while (!m.match[j]);
        wr   = 1;
        a    = cmp_addr(j, 5'h14);
        strb = 4'h1;
        wd   = 32'h3;
        q_wr.push_front(0);
        q_addr.push_front(a);
        q_strb.push_front(4'h0);
        q_wdata.push_front(0);
        n_writes++;
        n_clr_set++;
      end else if (q_wr.size() != 0 && $urandom_range(3) != 0) begin
        wr   = q_wr.pop_front();
        a    = q_addr.pop_front();
        strb = q_strb.pop_front();
        wd   = q_wdata.pop_front();
        rd   = !wr;
        if (wr) n_writes++;
        else n_reads++;
      end
      vif.req.wr    = wr;
      vif.req.rd    = rd;
      vif.req.addr  = a;
      vif.req.strb  = wr ? strb : 4'h0;
      vif.req.wdata = wd;
      vif.cmp_ns    = cns;
      vif.pd_ns     = pns;
      m.step(wr, rd, a, wr ? strb : 4'h0, wd, cns, pns);
      @(negedge vif.clk);
    end
    vif.req = '0;
    end_checks();
  endtask

  // Each case the test is meant to reach must have been reached, so that no check passes idle
  function void need(string what, int unsigned n);
    if (n == 0) err($sformatf("stimulus never reached: %s", what));
  endfunction

  function void end_checks();
    need("a one-shot match", m.n_oneshot);
    need("a periodic match", m.n_periodic);
    need("a late match", m.n_late);
    need("a wake pulse", m.n_wake);
    need("a wake mask bit dropped by the attribute", m.n_masked);
    need("a timestamp low-word read in the cycle after a carry", m.n_rd_carry);
    need("an event clear in the cycle of its event", n_clr_set);
    if (tname == "periodic") begin
      need("a periodic catch-up run", m.n_catchup);
      need("two comparators matching in one cycle", m.n_two);
      need("a software write in the cycle of a hardware update", m.n_sw_hw);
    end
    $display(
        {"%s: %0d cycles, %0d writes, %0d reads; matches: %0d one-shot, %0d periodic, %0d late, ",
         "%0d catch-up, %0d two at once; %0d wake pulses, %0d masked by the attribute, ",
         "%0d writes over a hardware update, %0d reads at a carry"}, tname, cycles, n_writes,
          n_reads, m.n_oneshot, m.n_periodic, m.n_late, m.n_catchup, m.n_two, m.n_wake, m.n_masked,
          m.n_sw_hw, m.n_rd_carry);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches", errors);
    $finish;
  endfunction
endclass
