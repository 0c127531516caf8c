// Base of the dependency matrix tests: builds the model, driver and checker, applies reset,
// runs the checker, the input randomizer and a cycle watchdog around the test's body, then the
// end-of-test checks.
virtual class dep_test_base;
  virtual dep_if   vif;
  int unsigned     num_pd;
  dep_model        model;
  dep_driver       drv;
  dep_checker      chk;
  longint unsigned watchdog_cycles = 200000;
  int unsigned     min_refused     = 0;  // the test's own expectation of refused writes
  int unsigned     min_accepted    = 1;

  function new(virtual dep_if vif, int unsigned num_pd);
    this.vif    = vif;
    this.num_pd = num_pd;
    model       = new(num_pd);
    drv         = new(vif, num_pd);
    chk         = new(vif, model, num_pd);
  endfunction

  pure virtual function string name();
  pure virtual task body();

  task reset(int unsigned cycles);
    #2;
    vif.rst_n = 1'b0;
    repeat (cycles) @(vif.cb);
    #2;
    vif.rst_n = 1'b1;
    @(vif.cb);
  endtask

  task watchdog();
    longint unsigned n = 0;
    forever begin
      @(vif.cb);
      n++;
      if (n >= watchdog_cycles) $fatal(1, "%s: watchdog: no end after %0d cycles", name(), n);
    end
  endtask

  // Random parent set: sparse, empty or dense.
  function bit [31:0] rand_parents();
    bit [31:0] p;
    case (dep_util::urange(
        0, 9
    ))
      0:    p = '0;
      1, 2: p = $urandom;
      default: begin
        p = '0;
        repeat (dep_util::urange(1, 3)) p[dep_util::urange(0, num_pd-1)] = 1'b1;
      end
    endcase
    return p & drv.mask();
  endfunction

  task wr(int unsigned c, bit [31:0] p, int unsigned gap);
    bit err, to;
    drv.write_row(c, p, err, to);
    repeat (gap) @(vif.cb);
  endtask

  task run();
    drv.idle();
    vif.rst_n = 1'b0;
    fork
      chk.run();
      watchdog();
    join_none
    reset(4);
    fork
      drv.run_inputs();
    join_none
    repeat (3) @(vif.cb);
    body();
    repeat (num_pd + 10) @(vif.cb);
    if (chk.n_acc < min_accepted) dep_util::fail($sformatf("only %0d writes accepted", chk.n_acc));
    if (chk.n_ref < min_refused) dep_util::fail($sformatf("only %0d writes refused", chk.n_ref));
    if (chk.n_out_checks < 500) dep_util::fail("too few output checks ran");
    $display("%s: %0d writes accepted, %0d refused, %0d output checks, %0d early-new cycles",
             name(), chk.n_acc, chk.n_ref, chk.n_out_checks, chk.n_window_new);
    dep_util::finish(name());
  endtask
endclass
