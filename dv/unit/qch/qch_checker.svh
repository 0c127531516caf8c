// Semantic model of the combiner, checked every cycle on the pins of both sides (n is the
// sample of cycle n; bridge inputs reach the combiner through two-flop synchronizers, so rules
// that involve them allow for that latency):
//  - quiescence: while a present controller holds (QREQn low, QACCEPTn low) the bridge is held
//    quiescent (bridge QREQn low and bridge QACCEPTn low);
//  - accept at once: a controller whose QREQn falls while another present controller holds the
//    bridge is accepted within two cycles, without a deny;
//  - deny fan-out: every controller waiting for entry when the bridge raises QDENY gets QDENY,
//    never an accept, within deny_max cycles; a controller QDENY rises only after a bridge QDENY
//    of the current entry; it falls only after the controller raised QREQn and the bridge QDENY
//    has been low for two cycles;
//  - exit: the bridge is held while any present controller holds QREQn low, so the bridge
//    QREQn rises (other than to complete a bridge deny) only when every present QREQn was high
//    in the previous cycle; a controller's QACCEPTn rises only after its QREQn rose, and, when
//    no other present controller had QREQn low in the previous cycle, only after the bridge
//    QACCEPTn rose;
//  - QACTIVE: every present port shows the bridge QACTIVE of two to four cycles before, all
//    ports the same value;
//  - reset: bridge QREQn low, every present controller QACCEPTn low.
class qch_checker;
  virtual qch_if vif;
  bit [31:0] pmask;
  int unsigned num_port;
  int unsigned deny_max = 12;

  bit [31:0] p_qreqn, p_acc, p_deny;
  bit p_dqreqn, p_dacc, p_ddeny;
  bit pp_ddeny;
  bit [3:0] dact_hist;
  bit [31:0] p_holding;
  bit p_valid = 0;
  bit in_reset = 0;
  bit [31:0] must_deny;
  longint deny_cycle;
  bit [31:0] fast;  // requests that must be accepted at once
  longint fast_cycle[32];
  bit deny_this_entry;

  // coverage of the interesting situations
  int unsigned n_fast = 0;
  int unsigned n_fanout = 0;  // bridge denies with two or more controllers waiting
  int unsigned n_exit_race = 0;  // a controller request while the bridge exits
  int unsigned n_bridge_exit = 0;

  bit trace;

  function new(virtual qch_if vif, int unsigned num_port, bit [31:0] pmask);
    trace         = $test$plusargs("trace");
    this.vif      = vif;
    this.num_port = num_port;
    this.pmask    = pmask;
  endfunction

  task run();
    forever begin
      @(vif.cb);
      qch_util::cycle++;
      step();
    end
  endtask

  function void step();
    bit     [31:0] qreqn = vif.cb.ctl_qreqn & pmask;
    bit     [31:0] acc = vif.cb.ctl_qacceptn & pmask;
    bit     [31:0] deny = vif.cb.ctl_qdeny & pmask;
    bit     [31:0] act = vif.cb.ctl_qactive & pmask;
    bit     [31:0] holding = ~qreqn & ~acc & pmask;
    bit     [31:0] waiting = ~qreqn & acc & ~deny & pmask;
    bit            dqreqn = vif.cb.dev_qreqn;
    bit            dacc = vif.cb.dev_qacceptn;
    bit            ddeny = vif.cb.dev_qdeny;
    longint        cyc = longint'(qch_util::cycle);
    if (trace) begin
      $display("[cycle %0d] rst %0b ctl qreqn %0h qacceptn %0h qdeny %0h qactive %0h", cyc,
               vif.cb.rst_n, qreqn, acc, deny, act);
      $display("  bridge qreqn %0b qacceptn %0b qdeny %0b qactive %0b", dqreqn, dacc, ddeny,
               vif.cb.dev_qactive);
    end
    if (!vif.cb.rst_n) begin
      if (in_reset) begin
        if (dqreqn) qch_util::fail("bridge QREQn high in reset");
        if (acc != '0) qch_util::fail($sformatf("controller QACCEPTn high in reset: %0h", acc));
      end
      in_reset        = 1;
      p_valid         = 0;
      must_deny       = '0;
      fast            = '0;
      deny_this_entry = 0;
      dact_hist       = '0;
      return;
    end
    in_reset = 0;
    if (p_valid) begin
      // quiescence
      if (holding != '0 && (dqreqn || dacc))
        qch_util::fail($sformatf(
                       "controllers %0h hold, bridge not quiescent (QREQn %0b QACCEPTn %0b)",
                       holding,
                       dqreqn,
                       dacc
                       ));
      // bridge exit only when no present controller had QREQn low in the previous cycle (the
      // raise that completes a bridge deny excepted)
      if (dqreqn && !p_dqreqn && !deny_this_entry) begin
        n_bridge_exit++;
        if ((~p_qreqn & pmask) != '0)
          qch_util::fail($sformatf(
                         "bridge exit while controllers %0h had QREQn low", ~p_qreqn & pmask));
      end
      if (dqreqn && (~qreqn & ~p_qreqn & pmask) != '0) n_exit_race++;
      if (!dqreqn && p_dqreqn) deny_this_entry = 0;
      if (ddeny) deny_this_entry = 1;
      // bridge deny: every waiting controller must be denied
      if (ddeny && !p_ddeny) begin
        must_deny  = waiting;
        deny_cycle = cyc;
        if ($countones(waiting) >= 2) n_fanout++;
      end
      for (int unsigned i = 0; i < num_port; i++) begin
        if (!pmask[i]) continue;
        // a new entry request
        if (!qreqn[i] && p_qreqn[i]) begin
          if ((p_holding & holding & ~(32'd1 << i)) != '0) begin
            fast[i]       = 1;
            fast_cycle[i] = cyc;
            n_fast++;
          end
        end
        // accepted
        if (!acc[i] && p_acc[i]) begin
          if (p_qreqn[i]) qch_util::fail($sformatf("port %0d: QACCEPTn fell without a request", i));
          if (must_deny[i])
            qch_util::fail($sformatf("port %0d: accepted though the bridge denied", i));
          fast[i] = 0;
        end
        if (fast[i] && cyc - fast_cycle[i] > 2) begin
          qch_util::fail($sformatf("port %0d: not accepted at once while the bridge was held", i));
          fast[i] = 0;
        end
        // denied
        if (deny[i] && !p_deny[i]) begin
          if (p_qreqn[i]) qch_util::fail($sformatf("port %0d: QDENY rose without a request", i));
          if (!deny_this_entry)
            qch_util::fail($sformatf("port %0d: QDENY without a bridge deny", i));
          if (fast[i]) qch_util::fail($sformatf("port %0d: denied while the bridge was held", i));
          must_deny[i] = 0;
          fast[i]      = 0;
        end
        if (must_deny[i] && cyc - deny_cycle > deny_max) begin
          qch_util::fail($sformatf(
                         "port %0d: bridge deny not passed on within %0d cycles", i, deny_max));
          must_deny[i] = 0;
        end
        if (!deny[i] && p_deny[i]) begin
          if (!p_qreqn[i]) qch_util::fail($sformatf("port %0d: QDENY fell before QREQn rose", i));
          if (p_ddeny || pp_ddeny)
            qch_util::fail($sformatf("port %0d: QDENY fell before the bridge QDENY fell", i));
        end
        // exit
        if (acc[i] && !p_acc[i]) begin
          if (!p_qreqn[i]) qch_util::fail($sformatf("port %0d: QACCEPTn rose without an exit", i));
          if ((~p_qreqn & pmask & ~(32'd1 << i)) == '0 && !p_dacc)
            qch_util::fail($sformatf("port %0d: last exit answered before the bridge exited", i));
        end
        // QACTIVE
        if (act[i] !== dact_hist[1] && act[i] !== dact_hist[2] && act[i] !== dact_hist[3])
          qch_util::fail($sformatf("port %0d: QACTIVE %0b not the bridge's", i, act[i]));
      end
      if (act != '0 && act != pmask)
        qch_util::fail($sformatf("QACTIVE differs between ports: %0h", act));
    end
    dact_hist = {dact_hist[2:0], vif.cb.dev_qactive};
    p_qreqn   = qreqn;
    p_acc     = acc;
    p_deny    = deny;
    p_holding = holding;
    p_dqreqn  = dqreqn;
    p_dacc    = dacc;
    pp_ddeny  = p_ddeny;
    p_ddeny   = ddeny;
    p_valid   = 1;
  endfunction
endclass
