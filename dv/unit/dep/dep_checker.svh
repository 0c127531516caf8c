// Cycle checker of the dependency matrix against dep_model.
// Timing model (every cycle n is the sample taken at the rising edge that ends it):
//  - a write is taken in the cycle where valid and ready are both high (cycle h); the model
//    decides accept or refuse there, from its own acyclicity search;
//  - the response pulse (cycle d) must carry error == refused, within DONE_MAX cycles;
//  - the table in force is the old one before cycle h and the new one from cycle d on; from h
//    to d-1 either is allowed (the specification says the new table governs from the cycle
//    after acceptance and leaves the internal check latency open: an output registered from the
//    next-state table shows the new table in cycle h+1);
//  - raise / parents_ready / children_clear in cycle n+1 equal the model functions of the table
//    in force in cycle n and of need_on / is_on driven in cycle n (registered outputs);
//  - row_o equals the table in force in cycle n or cycle n-1;
//  - ready is low while busy is high; busy follows every accepted write (closure recompute)
//    and lasts at most NUM_PD + 4 cycles; the next write is not taken before NUM_PD + 1 cycles
//    after an accepted one (Warshall needs NUM_PD pivots after the row update).
class dep_checker;
  localparam int unsigned DONE_MAX = 8;

  virtual dep_if vif;
  dep_model model;
  int unsigned num_pd;

  // counters for the test's own end checks
  int unsigned n_acc = 0;
  int unsigned n_ref = 0;
  int unsigned n_out_checks = 0;
  int unsigned n_window_new = 0;  // cycles where the outputs already matched the new table

  bit [31:0] prev_a[32];
  bit [31:0] prev_b[32];
  bit [31:0] prev_need;
  bit [31:0] prev_on;
  bit prev_valid;  // previous cycle was out of reset and its tables are known

  bit pend;
  bit pend_refuse;
  int unsigned pend_c;
  bit [31:0] pend_p;
  longint h_cycle;
  bit [31:0] pend_tab[32];
  longint last_acc_h = -1000;
  bit last_was_acc;
  bit busy_seen;
  int unsigned busy_run;

  bit in_reset = 1'b0;
  bit trace;

  function new(virtual dep_if vif, dep_model model, int unsigned num_pd);
    trace       = $test$plusargs("trace");
    this.vif    = vif;
    this.model  = model;
    this.num_pd = num_pd;
  endfunction

  function bit [31:0] mask();
    return (num_pd == 32) ? 32'hFFFF_FFFF : ((32'd1 << num_pd) - 1);
  endfunction

  function bit tab_eq(const ref bit [31:0] a[32], const ref bit [31:0] b[32]);
    for (int unsigned i = 0; i < num_pd; i++) if ((a[i] & mask()) != (b[i] & mask())) return 0;
    return 1;
  endfunction

  function bit outs_match(const ref bit [31:0] t[32], input bit [31:0] r, input bit [31:0] pr,
                          bit [31:0] cc);
    return ((r & mask()) == dep_model::f_raise(t, num_pd, prev_need)) &&
        ((pr & mask()) == dep_model::f_pready(t, num_pd, prev_on)) &&
        ((cc & mask()) == dep_model::f_cclear(t, num_pd, prev_need));
  endfunction

  function string tab_str(const ref bit [31:0] t[32]);
    string s = "";
    for (int unsigned i = 0; i < num_pd; i++) s = {s, $sformatf(" %0d:%0h", i, t[i] & mask())};
    return s;
  endfunction

  task run();
    forever begin
      @(vif.cb);
      dep_util::cycle++;
      check_cycle();
    end
  endtask

  function void check_cycle();
    bit [31:0] r, pr, cc;
    bit [31:0] rowv [32];
    bit [31:0] cur_a[32];
    bit [31:0] cur_b[32];
    if (trace) begin
      $display("[cycle %0d] rst_n %0b wr %0b/%0d/%0h ready %0b rsp %0b/%0b busy %0b",
               dep_util::cycle, vif.cb.rst_n, vif.cb.wr.valid, vif.cb.wr.child, vif.cb.wr.parents,
               vif.cb.wr_ready, vif.cb.rsp.done, vif.cb.rsp.error, vif.cb.busy);
      $display("  need %0h on %0h | raise %0h pready %0h cclear %0h row0 %0h row1 %0h row2 %0h",
               vif.cb.need_on, vif.cb.is_on, vif.cb.raise, vif.cb.parents_ready,
               vif.cb.children_clear, vif.cb.row[0], vif.cb.row[1], vif.cb.row[2]);
    end
    if (!vif.cb.rst_n) begin
      model.clear();
      pend         = 1'b0;
      prev_valid   = 1'b0;
      last_acc_h   = -1000;
      last_was_acc = 1'b0;
      busy_run     = 0;
      // the first sample in reset may precede the first clock edge of the reset
      if (in_reset) begin
        for (int unsigned i = 0; i < num_pd; i++) begin
          if ((vif.cb.row[i] & mask()) != '0)
            dep_util::fail($sformatf("row_o[%0d] not empty in reset", i));
        end
        if (vif.cb.rsp.done) dep_util::fail("rsp_o.done in reset");
      end
      in_reset = 1'b1;
      return;
    end
    in_reset = 1'b0;
    r        = vif.cb.raise;
    pr       = vif.cb.parents_ready;
    cc       = vif.cb.children_clear;
    foreach (rowv[i]) rowv[i] = (i < num_pd) ? vif.cb.row[i] : '0;

    // Registered outputs from the table(s) in force in the previous cycle.
    if (prev_valid) begin
      bit ma = outs_match(prev_a, r, pr, cc);
      bit mb = outs_match(prev_b, r, pr, cc);
      n_out_checks++;
      if (!ma && !mb) begin
        dep_util::fail({
                       $sformatf(
                           "outputs: raise %0h parents_ready %0h children_clear %0h; ",
                           r & mask(),
                           pr & mask(),
                           cc & mask()
                       ),
                       $sformatf(
                           "expected %0h %0h %0h (need_on %0h is_on %0h) table%s",
                           dep_model::f_raise(
                               prev_a, num_pd, prev_need
                           ),
                           dep_model::f_pready(
                               prev_a, num_pd, prev_on
                           ),
                           dep_model::f_cclear(
                               prev_a, num_pd, prev_need
                           ),
                           prev_need,
                           prev_on,
                           tab_str(
                               prev_a
                           )
                       )
                       });
      end
      if (!ma && mb) n_window_new++;
    end

    // Response pulse
    if (vif.cb.rsp.error && !vif.cb.rsp.done) dep_util::fail("rsp_o.error without done");
    if (vif.cb.rsp.done) begin
      if (!pend) begin
        dep_util::fail("rsp_o.done without a write");
      end else begin
        if (vif.cb.rsp.error != pend_refuse) begin
          dep_util::fail($sformatf(
                         "write row %0d parents %0h: DUT %s, model %s",
                         pend_c,
                         pend_p,
                         vif.cb.rsp.error ? "refused" : "accepted",
                         pend_refuse ? "refuses (cycle)" : "accepts"
                         ));
        end
        if (!pend_refuse) begin
          model.tab = pend_tab;
          n_acc++;
        end else begin
          n_ref++;
        end
        pend = 1'b0;
      end
    end else if (pend && (dep_util::cycle - h_cycle > DONE_MAX)) begin
      dep_util::fail($sformatf("no response within %0d cycles of the write", DONE_MAX));
      pend = 1'b0;
    end

    // Busy and ready
    if (vif.cb.busy) begin
      busy_seen = 1'b1;
      busy_run++;
      if (vif.cb.wr_ready) dep_util::fail("wr_ready high while busy (closure recompute)");
      if (busy_run > num_pd + 4)
        dep_util::fail($sformatf("busy longer than %0d cycles", num_pd + 4));
    end else begin
      busy_run = 0;
    end

    // Handshake
    if (vif.cb.wr.valid && vif.cb.wr_ready) begin
      if (pend) dep_util::fail("write taken while the previous one has no response");
      if (last_was_acc && !busy_seen)
        dep_util::fail("no closure recompute (busy) after an accepted write");
      if (last_was_acc && (longint'(dep_util::cycle) - last_acc_h < num_pd + 1))
        dep_util::fail($sformatf(
                       "write taken %0d cycles after an accepted one (closure needs %0d)",
                       longint'(dep_util::cycle) - last_acc_h,
                       num_pd
                       ));
      pend_c           = vif.cb.wr.child;
      pend_p           = vif.cb.wr.parents & mask();
      pend_refuse      = model.refuses(pend_c, pend_p);
      pend_tab         = model.tab;
      pend_tab[pend_c] = pend_p;
      pend             = 1'b1;
      h_cycle          = dep_util::cycle;
      busy_seen        = 1'b0;
      last_was_acc     = !pend_refuse;
      if (!pend_refuse) last_acc_h = dep_util::cycle;
    end

    // Tables in force in this cycle
    cur_a = model.tab;
    cur_b = model.tab;
    if (pend && !pend_refuse) cur_b = pend_tab;

    // row_o: table of this cycle or of the previous one
    if (!(tab_eq(
            rowv, cur_a
        ) || tab_eq(
            rowv, cur_b
        ) || (prev_valid && (tab_eq(
            rowv, prev_a
        ) || tab_eq(
            rowv, prev_b
        ))))) begin
      dep_util::fail($sformatf(
                     "row_o%s differs from the model table%s", tab_str(rowv), tab_str(cur_a)));
    end

    prev_a     = cur_a;
    prev_b     = cur_b;
    prev_need  = vif.cb.need_on & mask();
    prev_on    = vif.cb.is_on & mask();
    prev_valid = 1'b1;
  endfunction

endclass
