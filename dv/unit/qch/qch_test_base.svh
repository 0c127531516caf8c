// Base of the combiner tests: one controller agent per port (present or absent), the bridge
// agent, the checker, reset, a cycle watchdog, traffic for `cycles`, then a drain (every present
// controller exits) and the end-of-test checks.
virtual class qch_test_base;
  virtual qch_if          vif;
  int unsigned            num_port;
  bit              [31:0] pmask;
  qch_ctl_agent           ctl            [$];
  qch_dev_agent           dev;
  qch_checker             chk;
  longint unsigned        watchdog_cycles     = 400000;
  int unsigned            cycles              = 20000;
  bit                     running             = 0;

  function new(virtual qch_if vif, int unsigned num_port, bit [31:0] pmask);
    this.vif      = vif;
    this.num_port = num_port;
    this.pmask    = pmask;
    for (int unsigned i = 0; i < num_port; i++) begin
      qch_ctl_agent a;
      bit           pres;
      // the bit is copied first: Verilator 5.052 passes a bit-select argument unmasked
      pres = pmask[i];
      a    = new(vif, i, pres);
      ctl.push_back(a);
    end
    dev = new(vif);
    chk = new(vif, num_port, pmask);
  endfunction

  pure virtual function string name();
  pure virtual function void knobs();
  virtual task body();
    repeat (cycles) @(vif.cb);
  endtask
  virtual function void end_checks();
  endfunction

  task watchdog();
    longint unsigned n = 0;
    forever begin
      @(vif.cb);
      n++;
      if (n >= watchdog_cycles) $fatal(1, "%s: watchdog: no end after %0d cycles", name(), n);
    end
  endtask

  task reset(int unsigned n);
    #2;
    vif.rst_n = 1'b0;
    repeat (n) @(vif.cb);
    #2;
    vif.rst_n = 1'b1;
  endtask

  task drive_ctl();
    forever begin
      logic [31:0] q;
      @(vif.cb);
      q = vif.cb.ctl_qreqn;
      if (!vif.cb.rst_n) begin
        foreach (ctl[i]) begin
          ctl[i].reset_state();
          if (ctl[i].present) q[i] = 1'b0;
        end
      end else begin
        foreach (ctl[i]) ctl[i].step(q);
      end
      vif.cb.ctl_qreqn <= q;
    end
  endtask

  task run();
    int unsigned n;
    knobs();
    vif.rst_n        = 1'b0;
    vif.ctl_qreqn    = '0;
    vif.dev_qacceptn = 1'b0;
    vif.dev_qdeny    = 1'b0;
    vif.dev_qactive  = 1'b0;
    fork
      watchdog();
      chk.run();
      dev.run();
      drive_ctl();
    join_none
    reset(3);
    body();
    // drain: no new requests; every present controller ends in RUN
    foreach (ctl[i]) ctl[i].run_en = 0;
    n = 0;
    while (n < 2000) begin
      bit all_run = 1;
      @(vif.cb);
      n++;
      foreach (ctl[i]) if (ctl[i].present && ctl[i].st != qch_ctl_agent::C_RUN) all_run = 0;
      if (all_run) break;
    end
    if (n >= 2000) begin
      foreach (ctl[i]) if (ctl[i].present) $display("port %0d state %s", i, ctl[i].st.name());
      qch_util::fail("controllers did not all exit");
    end
    repeat (40) @(vif.cb);
    if (!vif.cb.dev_qreqn || !vif.cb.dev_qacceptn)
      qch_util::fail("bridge not running after every controller exited");
    begin
      int unsigned na = 0, nd = 0;
      foreach (ctl[i]) begin
        na += ctl[i].n_acc;
        nd += ctl[i].n_deny;
      end
      $display("%s: %0d accepts, %0d denies; bridge %0d entries, %0d denies, %0d exits", name(),
               na, nd, dev.n_entries, dev.n_denies, chk.n_bridge_exit);
      $display("%s: %0d at-once accepts, %0d deny fan-outs, %0d requests during a bridge exit",
               name(), chk.n_fast, chk.n_fanout, chk.n_exit_race);
      if (na < 20) qch_util::fail("too few accepted entries");
      if (dev.n_denies != 0 && nd == 0) qch_util::fail("bridge denies never reached a controller");
    end
    end_checks();
    qch_util::finish(name());
  endtask
endclass
