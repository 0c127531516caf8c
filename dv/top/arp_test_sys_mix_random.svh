// Random test of system states, wake-up timers, debug power requests and power traffic together
// (specification: system power-state controller, wake-up timer, debug power requests, the power
// path). Rows name every domain but the last few, which run in dynamic mode with random activity.
// Rounds: a software move (with or without HOLD, now and then replaced by a sleep request) or a
// sleep through the handshake; a device deny in some rounds (a partial outcome, random
// PARTIAL_BACK). During every phase, random steps: debug requests raised and dropped on random
// domains (during an entry, asleep, during an exit: a hold keeps a domain above its row),
// software requests to domains outside the rows in play and in some rounds to domains with the
// system target (dropped: their queue is held empty), dynamic activity, comparators one-shot or
// periodic with values in the past or ahead and random masks, random wake sources, wake inputs
// (also in the sleep request's cycle), event clears and reads of the three ranges. The system,
// timer, debug and power models check at once, at the pins every cycle and in every read; the
// timer model's matches are the system model's timer causes, and a debug hold keeps a domain
// from being reached below ON. A debug edge or a request to a held domain is made only where the
// models fix its order against the controller's steps (safe_edge). When the rounds wrote no
// request to a domain with the system target (a step draws one only while domains are held), a
// closing round makes one: a move with HOLD, a request to a held domain, the RELEASE. When no
// debug request rose on a domain held below ON during a move or the handshake (a step makes one
// only where safe_edge allows it in the step's cycle), a second closing round makes one: a sleep
// in a row that holds a row domain below ON, the rise while asleep, then the wake. Cycle budget:
// each phase at most PhaseMax cycles, its wait naming what it waited for; the watchdog sized from
// the rounds (one round more for each closing one).

// Random steps until COND; the phase fails after PhaseMax cycles, naming WHAT.
`define MIX_PHASE(COND, WHAT) \
  begin \
    longint t0; \
    t0 = now(); \
    env.drv.wait_begin(WHAT); \
    /* the models take the test's last pin change at the next cycle */ \
    env.wait_cycles(2); \
    while (!(COND)) begin \
      if (now() - t0 > PhaseMax) begin \
        env.drv.wait_end(WHAT); \
        wait_expired(WHAT, PhaseMax, $sformatf("controller model state %0d, ack %b", sys.st, \
                                               env.pmu_vif.sys_sleep_ack)); \
      end \
      step(now() - t0 > PhaseDrain); \
    end \
    env.drv.wait_end(WHAT); \
  end

class arp_test_sys_mix_random extends arp_test_sys_base;
  localparam logic [15:0] RegIrqEn = 16'h0014;
  localparam int unsigned IrqWkup = 21;
  localparam int unsigned IrqDbg = 22;
  localparam int unsigned IrqPll = 6;
  localparam int unsigned NC = NUM_WKUP_CMP;
  localparam int unsigned NDYN = (NUM_PD >= 8) ? 4 : 1;  // dynamic-mode domains, the last ones
  localparam int unsigned NROWD = NUM_PD - NDYN;  // domains the rows use
  // Cycles around a controller step within which no debug edge or held push is made
  localparam longint Guard = 24;
  localparam longint MinHold = 60;  // a debug request stays high at least this long
  localparam longint PhaseMax = 40000;  // one phase of a round (a move, an entry, a sleep, an exit)
  localparam longint PhaseDrain = 3000;  // past this in a phase, only debug falls, reads and waits
  localparam int unsigned MaxDbg = (NUM_PD >= 8) ? 3 : 2;  // debug requests high at once

  arp_ref_sys sys;
  arp_ref_wkup wk;
  arp_ref_dbg dbg;
  int unsigned rounds;
  logic [31:0] row_doms;  // domains the rows may name
  longint t_cause;  // last test action that may start a controller step
  longint dbg_t[NUM_PD];  // last edge of each debug request
  int dd;  // the domain whose entry is denied this round (-1 none)
  bit held_push_rnd;  // this round pushes to domains with the system target
  bit free_push;  // this round pushes to domains outside the rows in play
  bit cmp_ns[NC];
  longint wake_t[NUM_WAKE];  // last change of each wake input
  // Cover points of this test: a debug request rising on a domain held below ON by the system
  // target, per controller state (IDLE held, MOVE, ENTER, SLEEP, EXIT); a debug request falling on
  // a domain held above its row while a move, an entry or an exit waits for it; pushes dropped;
  // wake inputs in the sleep request's cycle; a wake by the non-secure line alone; requests per
  // controller state
  int unsigned c_above[5];
  int unsigned c_let_go;
  int unsigned c_push_drop;
  int unsigned c_push_free;
  int unsigned c_same_cycle;
  int unsigned c_ns_wake;
  int unsigned c_dbg_st[5];
  int unsigned n_moves;
  int unsigned n_sleeps;
  int unsigned n_sys_cmp;  // system register reads compared (the model out of flux)
  int unsigned n_ack_rise;  // edges of sys_sleep_ack_o (a short exit can end within one step)
  int unsigned n_ack_fall;

  function new(arp_env env);
    super.new(env, "sys_mix_random");
    sys      = env.model.sys;
    wk       = env.model.wk;
    dbg      = env.model.dbg;
    rounds   = (NUM_PD >= 8) ? 4 : 20;
    row_doms = 32'((64'd1 << NROWD) - 1);
    t_cause  = 0;
    dd       = -1;
    foreach (dbg_t[d]) dbg_t[d] = -100000;
    foreach (wake_t[i]) wake_t[i] = -100000;
    foreach (c_above[i]) c_above[i] = 0;
    foreach (c_dbg_st[i]) c_dbg_st[i] = 0;
    c_let_go     = 0;
    c_push_drop  = 0;
    c_push_free  = 0;
    c_same_cycle = 0;
    c_ns_wake    = 0;
    n_moves      = 0;
    n_sleeps     = 0;
    n_sys_cmp    = 0;
    n_ack_rise   = 0;
    n_ack_fall   = 0;
  endfunction

  // Counts the acknowledge's edges at the pin, every cycle
  task ack_edges();
    bit p;
    p = 1'b0;
    forever begin
      @(negedge env.pmu_vif.aon_clk);
      if (env.pmu_vif.sys_sleep_ack === 1'b1 && !p) n_ack_rise++;
      if (env.pmu_vif.sys_sleep_ack !== 1'b1 && p) n_ack_fall++;
      p = (env.pmu_vif.sys_sleep_ack === 1'b1);
    end
  endtask

  // ---- Guards -----------------------------------------------------------------------------------
  function longint now();
    return env.cycle();
  endfunction

  // A load or release of system targets may come within Guard cycles: a recent action of the
  // test, a step of the model the design may not have taken yet, a command not yet taken, a
  // sleep request not yet served, or (entering or asleep) a wake cause that may be present or a
  // comparator named as a wake source that matches soon.
  function bit cause_soon();
    logic [ 4:0] ws;
    logic [ 4:0] wm;
    logic [31:0] src;
    if (now() < t_cause + Guard) return 1'b1;
    // The model's last step: the design takes it up to the completion lag later
    if (now() <= sys.t_quiet) return 1'b1;
    if (sys.cq_n.size() > 0) return 1'b1;
    if (env.pmu_vif.sys_sleep_req === 1'b1 && !sys.served) return 1'b1;
    if (sys.st == arp_ref_sys::ST_ENTER || sys.st == arp_ref_sys::ST_SLEEP) begin
      sys.wake_causes(ws, wm);
      if (wm != 0) return 1'b1;
      src = env.regs.get_rw(sys_reg(SYS_WAKE_SRC));
      for (int j = 0; j < NC; j++) begin
        if (src[j] && wk.E[j] && wk.V[j] <= wk.T + 64'(Guard)) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // The move in progress cannot complete within Guard cycles for a reason other than domain d: a
  // domain of the move that has a transition through ON still to make, has just started one from
  // ON, or is held above its row by its own debug request (dropped later by this test).
  function bit far_other(int d);
    for (int x = 0; x < NUM_PD; x++) begin
      // The denied domain leaves its move early: never the one that keeps it going
      if (x == d || x == dd || !sys.act[x]) continue;
      if (env.mon.rec[x] == null) begin
        if (env.mon.settled[x] != sys.tgt[x] &&
            (env.mon.settled[x] == ModeOn || sys.tgt[x] == ModeOn))
          return 1'b1;
      end else if (now() - env.mon.rec[x].t_open <= 2 && env.mon.rec[x].from_mode == ModeOn) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A wake cause applied now meets the controller in one state in the design and in the model:
  // asleep with nothing due, not in a handshake (where it is ignored, or a level that the next
  // entry finds at once), or entering with an entry that cannot complete within Guard cycles.
  function bit cause_ok();
    if (sys.st == arp_ref_sys::ST_SLEEP) return sys.quiet();
    if (sys.st == arp_ref_sys::ST_ENTER) return far_other(-1);
    return 1'b1;
  endfunction

  // Comparator j's match is a wake cause: named by SYS_WAKE_SRC, or an interrupt line is (its
  // pending bit is on a line)
  function bit cmp_cause(int j);
    logic [31:0] src;
    src = env.regs.get_rw(sys_reg(SYS_WAKE_SRC));
    return src[j] || src[SYS_SRC_IRQ_S] || src[SYS_SRC_IRQ_NS];
  endfunction

  function bit irq_cause();
    logic [31:0] src;
    src = env.regs.get_rw(sys_reg(SYS_WAKE_SRC));
    return src[SYS_SRC_IRQ_S] || src[SYS_SRC_IRQ_NS];
  endfunction

  // A debug edge on d now has one order against the controller's steps in the design and in the
  // models: no load or release due, and d either without a system target below ON or, within a
  // move, entry or exit, not the domain whose reach could complete it now.
  function bit safe_edge(int d, bit rise);
    if (d == dd) return 1'b0;
    if (!rise && now() - dbg_t[d] < MinHold) return 1'b0;
    if (cause_soon()) return 1'b0;
    // With an interrupt line as a wake source the rise's DBG event is a wake cause
    if (rise && irq_cause() && !cause_ok()) return 1'b0;
    if (!sys.act[d] || sys.tgt[d] == ModeOn) return 1'b1;
    if (!(sys.st inside {arp_ref_sys::ST_MOVE, arp_ref_sys::ST_ENTER, arp_ref_sys::ST_EXIT}))
      return 1'b1;
    if (!rise && env.mon.rec[d] == null && env.mon.settled[d] == ModeOn) return 1'b1;
    return far_other(d);
  endfunction

  // Rows a load may still give targets from in this round (the return or the exit).
  function logic [31:0] next_mask();
    int r;
    r = -1;
    if (sys.st == arp_ref_sys::ST_MOVE && !sys.is_return) r = sys.row_wake(sys.tgt_row);
    if (sys.st == arp_ref_sys::ST_ENTER) r = sys.row_wake(sys.tgt_row);
    if (sys.st == arp_ref_sys::ST_SLEEP) r = sys.row_wake(sys.cur_row);
    if (r < 0) return '0;
    return env.regs.get_rw(sys_row_reg(r, SYS_ROW_MASK));
  endfunction

  function int st_index();
    case (sys.st)
      arp_ref_sys::ST_MOVE:  return 1;
      arp_ref_sys::ST_ENTER: return 2;
      arp_ref_sys::ST_SLEEP: return 3;
      arp_ref_sys::ST_EXIT:  return 4;
      default:               return 0;
    endcase
  endfunction

  // ---- Stimulus helpers -------------------------------------------------------------------------
  task wk_wr(int unsigned j, logic [4:0] ro, logic [31:0] v);
    env.wr(arp_ref_wkup::addr(j, ro), v, 4'hF, cmp_ns[j]);
  endtask

  // Comparator j programmed (disabled first, the section's advice) and enabled.
  task program_cmp(int unsigned j, logic [63:0] v, bit periodic, logic [31:0] ival,
                   logic [31:0] mask);
    wk_wr(j, arp_ref_wkup::C_CTRL, 32'h0);
    wk_wr(j, arp_ref_wkup::C_VAL_LO, v[31:0]);
    wk_wr(j, arp_ref_wkup::C_VAL_HI, v[63:32]);
    wk_wr(j, arp_ref_wkup::C_IVAL, ival);
    wk_wr(j, arp_ref_wkup::C_MASK, mask);
    wk_wr(j, arp_ref_wkup::C_CTRL, {30'd0, periodic, 1'b1});
    t_cause = now();
  endtask

  // A random comparator programming: past, near or far ahead, one-shot or periodic, a random
  // mask of row domains (the dynamic domains are left out of timer masks).
  // A comparator whose match is a wake cause gets a one-shot value in the past (its match follows
  // the enable at once) when a cause may be applied now, or a value far ahead.
  task random_cmp(int unsigned j);
    logic        [63:0] v;
    int unsigned        k;
    if (cmp_cause(j)) begin
      if (cause_ok() && $urandom_range(0, 1)) v = wk.T - 64'($urandom_range(0, 3000));
      else v = wk.T + (64'd1 << 34);
      $display("%t SYS MIX cycle %0d: comparator %0d one-shot at 0x%0h (a wake cause)", $realtime,
               now(), j, v);
      program_cmp(j, v, 1'b0, 32'd0, $urandom() & row_doms);
      return;
    end
    k = $urandom_range(0, 9);
    if (k < 3) v = wk.T - 64'($urandom_range(0, 3000));
    else if (k < 9) v = wk.T + 64'($urandom_range(60, 2500));
    else v = wk.T + (64'd1 << 34);
    $display("%t SYS MIX cycle %0d: comparator %0d at 0x%0h", $realtime, now(), j, v);
    program_cmp(j, v, $urandom_range(0, 2) == 0, $urandom_range(150, 1500), $urandom() & row_doms);
  endtask

  task dbg_set(int unsigned d, bit v);
    c_dbg_st[st_index()]++;
    if (v && sys.act[d] && sys.tgt[d] != ModeOn) c_above[st_index()]++;
    if (!v && sys.act[d] && sys.tgt[d] != ModeOn && env.mon.settled[d] == ModeOn &&
        sys.st inside {arp_ref_sys::ST_MOVE, arp_ref_sys::ST_ENTER, arp_ref_sys::ST_EXIT})
      c_let_go++;
    $display("%t SYS MIX cycle %0d: debug request %0d %0b (state %0d, act %0b, row mode %0d)",
             $realtime, now(), d, v, sys.st, sys.act[d], sys.tgt[d]);
    #($urandom_range(1, AON_PERIOD_PS - 1) * 1ps);
    env.pmu_vif.dbg_req[d] = v;
    dbg_t[d]               = now();
    env.wait_cycles(1);
  endtask

  task set_wake_pin(int unsigned i, bit v);
    $display("%t SYS MIX cycle %0d: wake input %0d %0b (state %0d)", $realtime, now(), i, v,
             sys.st);
    env.pmu_vif.wake[i] = v;
    wake_t[i]           = now();
    t_cause             = now();
  endtask

  // Interrupt enables of both banks: WKUP and DBG only, the timer model's line check on (the
  // system source's events stay off the lines)
  task irq_setup();
    logic [31:0] bits;
    bits = (32'd1 << IrqWkup) | (32'd1 << IrqDbg);
    env.sec.irqm.set_active(IrqWkup, 1'b1);
    env.sec.irqm.set_active(IrqDbg, 1'b1);
    for (int i = 0; i < NUM_PD; i++) begin
      env.sec.irqm.pend[IrqWkup][i] = arp_sec_irq::P_X;
      env.sec.irqm.pend[IrqDbg][i]  = arp_sec_irq::P_X;
    end
    env.wr(RegIrqEn, bits);
    env.wr(RegIrqEn, bits, 4'hF, 1'b1);
    env.sec.irqm.set_active(IrqWake, 1'b1);
    env.sec.irqm.set_active(IrqPll, 1'b1);
    for (int i = 0; i < NUM_PD; i++) env.sec.irqm.pend[IrqWake][i] = arp_sec_irq::P_X;
    for (int i = 0; i < NUM_PLL; i++) env.sec.irqm.pend[IrqPll][i] = arp_sec_irq::P_X;
    // The security split's interrupt model keeps no SYS events (SYS_EVT is the system model's)
    env.sec.irqm.set_active(IRQ_SYS, 1'b1);
    env.wait_cycles(20);
    wk.en_s    = bits;
    wk.en_ns   = bits;
    wk.irq_chk = 1'b1;
  endtask

  // Clears the WKUP and DBG pending bits of both banks (the line check off around the writes)
  task irq_clear();
    wk.irq_chk = 1'b0;
    env.wr(RegIrqRaw, (32'd1 << IrqWkup) | (32'd1 << IrqDbg));
    env.wr(RegIrqRaw, (32'd1 << IrqWkup) | (32'd1 << IrqDbg), 4'hF, 1'b1);
    env.rd(16'h0000);
    env.wait_cycles(4);
    wk.irq_cleared(1'b1, 1'b1);
    wk.irq_chk = 1'b1;
    t_cause    = now();
  endtask

  // A software request to domain d with the system target (dropped: the queue is held empty),
  // a row domain whose target has not changed within the model's margin, asleep or held in
  // IDLE, with no load or release due. done: it was written.
  task held_push(int unsigned d, int md, output bit done);
    done = 1'b0;
    if (d >= NROWD || d == dd || !sys.act[d] || sys.tgt_now(d) < 0) return;
    if (env.model.queued(d) + 1 >= QDEPTH || cause_soon()) return;
    if (!(sys.st == arp_ref_sys::ST_SLEEP || sys.st == arp_ref_sys::ST_IDLE)) return;
    $display("%t SYS MIX cycle %0d: request PD%0d %0d (held, dropped)", $realtime, now(), d, md);
    req(d, md);
    c_push_drop++;
    done = 1'b1;
  endtask

  task sys_check(string what);
    if (sys.quiet()) n_sys_cmp++;
    check_sys(what);
  endtask

  // ---- One random step --------------------------------------------------------------------------
  // drain: only debug falls, reads and waits (the phase is long: let every hold go).
  task step(bit drain);
    int unsigned        a;
    int unsigned        d;
    logic        [31:0] v;
    d = $urandom_range(0, NUM_PD - 1);
    a = drain ? 40 + $urandom_range(0, 26) : $urandom_range(0, 99);
    if (drain) begin
      for (int x = 0; x < NUM_PD; x++) begin
        if (env.pmu_vif.dbg_req[x] && safe_edge(x, 1'b0)) begin
          dbg_set(x, 1'b0);
          break;
        end
      end
    end
    if (a < 18) begin
      // A debug request rises or falls
      bit up;
      up = !env.pmu_vif.dbg_req[d];
      if (up && $countones(env.pmu_vif.dbg_req) >= MaxDbg) begin
        // As many up as the test keeps: one of them falls instead
        for (int x = 0; x < NUM_PD; x++) if (env.pmu_vif.dbg_req[x]) d = x;
        up = 1'b0;
      end
      // No rise over a queued request: a hold keeps a request below ON queued, which a later
      // load giving the domain a system target flushes (the model keeps it)
      if (safe_edge(d, up) && !(up && env.model.queued(d) > 0)) dbg_set(d, up);
    end else if (a < 32) begin
      // Software request: a domain outside the rows in play without a system target for the
      // model's margin (a release is seen at the pins before the design takes it), or (held_push
      // rounds) one with the system target, which drops it
      if (d < NROWD && d != dd && env.model.queued(d) + 1 < QDEPTH) begin
        int          md;
        logic [31:0] nm;
        md = $urandom_range(0, 3);
        nm = next_mask();
        if (sys.tgt_now(
                d
            ) == -1 && !nm[d] && free_push && !env.pmu_vif.dbg_req[d] && !cause_soon()) begin
          dbg.note_sw_req(d, md);
          $display("%t SYS MIX cycle %0d: request PD%0d %0d (outside)", $realtime, now(), d, md);
          req(d, md);
          c_push_free++;
        end else if (held_push_rnd) begin
          bit done;
          held_push(d, md, done);
        end
      end
    end else if (a < 40) begin
      // Activity of a dynamic domain
      int unsigned x;
      x = NROWD + $urandom_range(0, NDYN - 1);
      for (int s = 0; s < NUM_SLOT; s++) set_slot_act(x, s, $urandom_range(0, 3) - 1);
    end else if (a < 48) begin
      env.wait_cycles($urandom_range(1, 3));
      sys_check("random read");
    end else if (a < 54) begin
      logic [4:0] ro;
      ro = 5'(4 * $urandom_range(0, 5));
      env.read(arp_ref_wkup::addr($urandom_range(0, NC - 1), ro), v, 1'b0);
    end else if (a < 58) begin
      env.read(16'h4C00 + 16'(4 * $urandom_range(0, 2)), v, 1'b0, $urandom_range(0, 1));
    end else if (a < 61) begin
      env.read(wk_reg(WK_TS_LO), v, 1'b0);
      env.read(wk_reg(WK_TS_HI), v, 1'b0);
    end else if (a < 64) begin
      env.wr(16'h4C08, $urandom());
    end else if (a < 67) begin
      wk_wr($urandom_range(0, NC - 1), arp_ref_wkup::C_EVT, 32'h3);
    end else if (a < 72) begin
      // A comparator reprogrammed (a wake cause when the system sources name it)
      random_cmp($urandom_range(0, NC - 1));
    end else if (a < 75) begin
      // A wake input changes (enabled or not as a wake source)
      int unsigned i;
      i = $urandom_range(0, NUM_WAKE - 1);
      // An enabled input rises only where a cause may be applied; no pulse shorter than the
      // synchronizer's window
      if (now() - wake_t[i] >= 10 && (env.pmu_vif.wake[i] || !env.regs.get_rw(
              sys_reg(SYS_WAKE_EN)
          ) [i] || cause_ok()))
        set_wake_pin(i, !env.pmu_vif.wake[i]);
    end
    env.wait_cycles($urandom_range(1, 40));
  endtask


  // ---- Table ------------------------------------------------------------------------------------
  task random_row(int r);
    masks[r]    = $urandom() & row_doms;
    wake_row[r] = $urandom_range(NUM_SYS_ROW - 1, 0);
    for (int d = 0; d < NUM_PD; d++) modes[r][d] = $urandom_range(3, 0);
    write_row(r);
  endtask

  // ---- Rounds -----------------------------------------------------------------------------------
  task round_move(int n, int r);
    bit    hold;
    bit    preempt;
    string w;
    hold = $urandom_range(1, 0);
    preempt = ($urandom_range(4, 0) == 0);
    w = $sformatf("round %0d: move to row %0d, HOLD %0d, sleep request during it %0d", n, r, hold,
                  preempt);
    $display("%t SYS MIX %s", $realtime, w);
    free_push = !preempt;
    sys_ctrl(preempt, $urandom_range(1, 0), $urandom_range(NUM_SYS_ROW - 1, 0));
    sys_cmd(r, hold);
    t_cause = now();
    if (preempt) begin
      env.wait_cycles($urandom_range(3, 60));
      if (sys.st == arp_ref_sys::ST_MOVE || sys.cq_n.size() > 0) begin
        env.drv.sleep_req(1'b1);
        t_cause = now();
        sleep_phases(n, w);
        n_sleeps++;
        return;
      end
    end
    `MIX_PHASE(sys.st == arp_ref_sys::ST_IDLE && sys.quiet(), {w, ": move done"})
    sys_check({w, ": done"});
    if (hold) begin
      repeat ($urandom_range(2, 8)) step(1'b0);
      sys_cmd(0, 1'b0, 1'b1);
      t_cause = now();
      `MIX_PHASE(sys.st == arp_ref_sys::ST_IDLE && sys.quiet(), {w, ": release"})
    end
    n_moves++;
  endtask

  // A debug request may rise now on row domain x held below ON by the system target: low, fewer
  // than MaxDbg up, nothing queued (as step), and safe_edge.
  function bit may_rise_above(int x);
    if (!sys.act[x] || sys.tgt[x] == ModeOn || env.pmu_vif.dbg_req[x]) return 1'b0;
    if ($countones(env.pmu_vif.dbg_req) >= MaxDbg || env.model.queued(x) > 0) return 1'b0;
    return safe_edge(x, 1'b1);
  endfunction

  // The handshake from the request raised: entry, asleep (a cause applied after a few steps if
  // none has woken the system), exit; then the request's fall. aim: asleep, before the wake, a
  // debug request rises on a domain held below ON by the system target where safe_edge allows it
  // (the closing round_above).
  task sleep_phases(int n, string w, bit aim = 1'b0);
    int unsigned k;
    longint      t0;
    int unsigned nr;
    int unsigned nf;
    nr = n_ack_rise;
    nf = n_ack_fall;
    `MIX_PHASE(n_ack_rise > nr, {w, ": acknowledge rise"})
    k  = $urandom_range(0, 5);
    t0 = now();
    env.drv.wait_begin({w, ": acknowledge fall"});
    while (n_ack_fall == nf) begin
      if (aim && sys.st == arp_ref_sys::ST_SLEEP && sys.quiet()) begin
        for (int x = 0; x < NROWD && aim; x++) begin
          if (may_rise_above(x)) begin
            dbg_set(x, 1'b1);
            aim = 1'b0;
          end
        end
        // The wake waits for the rise
        if (aim) k = (k == 0) ? 1 : k;
      end
      // Asleep with nothing due: after k steps a cause that wakes for certain (again after three
      // more steps if a step took it away before the design saw it)
      if (sys.st == arp_ref_sys::ST_SLEEP && sys.quiet()) begin
        if (k == 0) begin
          apply_wake(w);
          k = 3;
        end else begin
          k--;
        end
      end
      if (now() - t0 > 2 * PhaseMax) begin
        env.drv.wait_end({w, ": acknowledge fall"});
        wait_expired({w, ": acknowledge fall (asleep, then the exit)"}, 2 * PhaseMax, $sformatf(
                     "controller model state %0d", sys.st));
      end
      step(now() - t0 > 2 * PhaseDrain);
    end
    env.drv.wait_end({w, ": acknowledge fall"});
    // The requester lowers its request some time after the acknowledge fell
    if (env.pmu_vif.sys_sleep_req === 1'b1) begin
      repeat ($urandom_range(0, 3)) step(1'b0);
      env.drv.sleep_req(1'b0);
    end
    t_cause = now();
    `MIX_PHASE(sys.st == arp_ref_sys::ST_IDLE && sys.quiet(), {w, ": idle after the wake"})
    sys_check({w, ": after"});
  endtask

  // A cause that wakes the system for certain: an enabled wake input, a comparator the sources
  // name given a value in the past, or the request withdrawn early.
  task apply_wake(string w);
    logic [31:0] en;
    logic [31:0] src;
    int          c;
    en  = env.regs.get_rw(sys_reg(SYS_WAKE_EN));
    src = env.regs.get_rw(sys_reg(SYS_WAKE_SRC));
    c   = $urandom_range(0, 2);
    if (c == 0 && en[NUM_WAKE-1:0] == 0) c = 1;
    if (c == 1 && src[NC-1:0] == 0) c = 2;
    $display("%t SYS MIX %s: wake applied (%0d)", $realtime, w, c);
    case (c)
      0: begin
        for (int i = 0; i < NUM_WAKE; i++) begin
          if (en[i]) begin
            set_wake_pin(i, 1'b1);
            break;
          end
        end
      end
      1: begin
        for (int j = 0; j < NC; j++) begin
          if (src[j]) begin
            program_cmp(j, wk.T - 64'($urandom_range(0, 500)), $urandom_range(0, 1), 32'd400,
                        $urandom() & row_doms);
            break;
          end
        end
      end
      default: begin
        env.drv.sleep_req(1'b0);
        t_cause = now();
      end
    endcase
  endtask

  // The entry to row r cannot complete within a few cycles of its load: a domain of the row has
  // a transition through ON to make (one is given one if none has), so that a wake input in the
  // request's cycle reverses the entry in the design and in the model alike.
  task ensure_long(int r);
    logic [31:0] m;
    m = env.regs.get_rw(sys_row_reg(r, SYS_ROW_MASK));
    for (int d = 0; d < NROWD; d++) begin
      if (d == dd || !m[d]) continue;
      if (env.mon.settled[d] != modes[r][d] &&
          (env.mon.settled[d] == ModeOn || modes[r][d] == ModeOn))
        return;
    end
    for (int d = 0; d < NROWD; d++) begin
      if (d == dd) continue;
      masks[r][d] = 1'b1;
      modes[r][d] = (env.mon.settled[d] == ModeOn) ? ModeOff : ModeOn;
      write_row(r);
      return;
    end
  endtask

  // The closing round, made when the random rounds wrote no request to a domain with the system
  // target (they do so only where a step draws one while domains are held: asleep, or IDLE after
  // a move with HOLD): a software move with HOLD to a row that names a row domain, once it is
  // done a request to the first held domain that may take one, some random steps, the RELEASE.
  task round_held(int n);
    int     r;
    string  w;
    bit     done;
    longint t_w;
    r  = $urandom_range(NUM_SYS_ROW - 1, 0);
    dd = -1;
    if ((masks[r] & row_doms) == 0) begin
      masks[r][0] = 1'b1;
      write_row(r);
    end
    w = $sformatf("round %0d (closing): move to row %0d, HOLD 1, a request to a held domain", n, r);
    $display("%t SYS MIX %s", $realtime, w);
    free_push = 1'b1;
    sys_ctrl(1'b0, $urandom_range(1, 0), $urandom_range(NUM_SYS_ROW - 1, 0));
    sys_cmd(r, 1'b1);
    t_cause = now();
    `MIX_PHASE(sys.st == arp_ref_sys::ST_IDLE && sys.quiet(), {w, ": move done"})
    sys_check({w, ": done"});
    done = 1'b0;
    t_w  = now();
    env.drv.wait_begin({w, ": a held domain that may take a request"});
    while (!done) begin
      for (int x = 0; x < NROWD && !done; x++) held_push(x, $urandom_range(0, 3), done);
      if (!done && now() - t_w > PhaseMax) begin
        env.drv.wait_end({w, ": a held domain that may take a request"});
        wait_expired({w, ": a held domain that may take a request"}, PhaseMax, $sformatf(
                     "controller model state %0d", sys.st));
      end
      if (!done) env.wait_cycles(1);
    end
    env.drv.wait_end({w, ": a held domain that may take a request"});
    repeat ($urandom_range(2, 8)) step(1'b0);
    sys_cmd(0, 1'b0, 1'b1);
    t_cause = now();
    `MIX_PHASE(sys.st == arp_ref_sys::ST_IDLE && sys.quiet(), {w, ": release"})
    n_moves++;
    settle($sformatf("round %0d settled", n));
    sys_check($sformatf("round %0d", n));
    env.check_status();
    clear_evt();
  endtask

  // The closing round, made when no debug request rose on a domain held below ON during a move
  // or the handshake (the random steps make such a rise only where safe_edge allows it at the
  // step's cycle): a sleep in a row that gives the first row domain whose debug request is low a
  // mode below ON, wake input 0 the only wake source; asleep, a debug request rises on a domain
  // the row holds below ON, then a cause wakes the system.
  task round_above(int n);
    int    r;
    int    x;
    string w;
    r  = $urandom_range(NUM_SYS_ROW - 1, 0);
    dd = -1;
    x  = 0;
    while (x < NROWD - 1 && env.pmu_vif.dbg_req[x]) x++;
    masks[r][x] = 1'b1;
    modes[r][x] = $urandom_range(ModeFullRet, ModeOff);
    write_row(r);
    w = $sformatf("round %0d (closing): sleep in row %0d, a debug request rising asleep", n, r);
    $display("%t SYS MIX %s", $realtime, w);
    free_push = 1'b1;
    sys_ctrl(1'b1, $urandom_range(1, 0), r);
    env.wr(sys_reg(SYS_WAKE_EN), 32'h1);
    env.wr(sys_reg(SYS_WAKE_SRC), 32'h0);
    wait_sys_idle({w, ": idle before the request"});
    env.drv.sleep_req(1'b1);
    t_cause = now();
    sleep_phases(n, w, 1'b1);
    n_sleeps++;
    for (int i = 0; i < NUM_WAKE; i++) env.pmu_vif.wake[i] = 1'b0;
    t_cause = now();
    settle($sformatf("round %0d settled", n));
    sys_check($sformatf("round %0d", n));
    env.check_status();
    clear_evt();
  endtask

  task round_sleep(int n, int r);
    logic        [31:0] en;
    logic        [31:0] src;
    bit                 same;
    string              w;
    int unsigned        irq_before;
    en = $urandom() & 32'((64'd1 << NUM_WAKE) - 1);
    src = $urandom() & 32'((1 << NC) - 1);
    src[SYS_SRC_IRQ_S] = ($urandom_range(0, 4) == 0);
    src[SYS_SRC_IRQ_NS] = ($urandom_range(0, 3) == 0);
    same = ($urandom_range(0, 4) == 0);
    w = $sformatf(
        {
          "round %0d: sleep in row %0d, wake inputs 0x%0h, sources 0x%05h,",
          " wake input in the request's cycle %0d"
        },
        n,
        r,
        en,
        src,
        same
    );
    $display("%t SYS MIX %s", $realtime, w);
    free_push = 1'b1;
    sys_ctrl(1'b1, $urandom_range(1, 0), r);
    env.wr(sys_reg(SYS_WAKE_EN), en);
    env.wr(sys_reg(SYS_WAKE_SRC), src);
    if (src[SYS_SRC_IRQ_S] || src[SYS_SRC_IRQ_NS]) begin
      // The lines as wake sources: the pending bits cleared first, with every comparator off
      // (no match during the clear, whose cycle the timer model does not know)
      for (int j = 0; j < NC; j++) wk_wr(j, arp_ref_wkup::C_CTRL, 32'h0);
      irq_clear();
    end
    for (int j = 0; j < NC; j++) if ($urandom_range(0, 1)) random_cmp(j);
    if (same) ensure_long(r);
    wait_sys_idle({w, ": idle before the request"});
    irq_before = sys.cov_cause[arp_ref_sys::C_IRQ];
    if (same) begin
      int unsigned i;
      // A wake input and the request in the same aon_clk cycle
      i = $urandom_range(0, NUM_WAKE - 1);
      for (int x = 0; x < NUM_WAKE; x++) if (en[x]) i = x;
      #($urandom_range(1, AON_PERIOD_PS / 2) * 1ps);
      env.pmu_vif.wake[i]       = 1'b1;
      env.pmu_vif.sys_sleep_req = 1'b1;
      c_same_cycle++;
    end else begin
      env.drv.sleep_req(1'b1);
    end
    t_cause = now();
    sleep_phases(n, w);
    if (sys.cov_cause[arp_ref_sys::C_IRQ] > irq_before && src[SYS_SRC_IRQ_NS] &&
        !src[SYS_SRC_IRQ_S])
      c_ns_wake++;
    n_sleeps++;
  endtask

  task body();
    int unsigned seed;
    int unsigned nrounds;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if ($value$plusargs("rounds=%d", nrounds)) rounds = nrounds;
    env.watchdog_cycles = 200000 + longint'(rounds + 2) * 60000;
    sys.tmr_exact       = 1'b1;
    fork
      ack_edges();
    join_none
    setup_default();
    // Attributes: domain 0 non-secure, random comparator attributes (a non-secure comparator is
    // programmed by the non-secure world)
    env.wr(sec_reg(SEC_PD_NS), 32'h1);
    begin
      logic [31:0] a;
      a = $urandom() & 32'((1 << NC) - 1);
      for (int j = 0; j < NC; j++) cmp_ns[j] = a[j];
      env.wr(sec_reg(SEC_WKUP_NS), a);
    end
    irq_setup();
    for (int x = NROWD; x < NUM_PD; x++) begin
      set_ctrl(x, 1'b1, $urandom_range(0, 1), $urandom_range(8, 60));
      for (int s = 0; s < NUM_SLOT; s++) set_slot_act(x, s, $urandom_range(0, 3) - 1);
    end
    for (int r = 0; r < NUM_SYS_ROW; r++) random_row(r);
    for (int n = 0; n < rounds; n++) begin
      int r;
      r             = $urandom_range(NUM_SYS_ROW - 1, 0);
      dd            = -1;
      held_push_rnd = $urandom_range(0, 1);
      env.drv.set_dev_behaviour(0, 0, $urandom_range(30, 0));
      if ($urandom_range(0, 1)) random_row(r);
      if ($urandom_range(0, 3) == 0) begin
        // A deny of one domain's entry: ON before the round (no debug request on it), OFF in
        // the row
        int x;
        x = $urandom_range(0, NROWD - 1);
        if (!env.pmu_vif.dbg_req[x]) begin
          dd = x;
          req(dd, ModeOn);
          settle($sformatf("round %0d: PD%0d ON before its deny", n, dd));
          masks[r][dd] = 1'b1;
          modes[r][dd] = ModeOff;
          write_row(r);
          env.drv.qdev[dd][0].force_next = 1;
          env.drv.pdev[dd][0].force_next = 1;
        end
      end
      if ($urandom_range(0, 2) == 0) round_move(n, r);
      else round_sleep(n, r);
      if (dd >= 0) begin
        env.drv.qdev[dd][0].force_next = -1;
        env.drv.pdev[dd][0].force_next = -1;
      end
      dd = -1;
      for (int i = 0; i < NUM_WAKE; i++) env.pmu_vif.wake[i] = 1'b0;
      for (int j = 0; j < NC; j++) wk_wr(j, arp_ref_wkup::C_CTRL, 32'h0);
      t_cause = now();
      settle($sformatf("round %0d settled", n));
      sys_check($sformatf("round %0d", n));
      env.check_status();
      clear_evt();
    end
    if (c_push_drop == 0) round_held(rounds);
    if (c_above[1] + c_above[2] + c_above[3] + c_above[4] == 0) round_above(rounds + 1);
    // The end: every request released, every comparator off, the domains settled where the
    // models expect, the three ranges read against the models
    for (int d = 0; d < NUM_PD; d++) begin
      if (env.pmu_vif.dbg_req[d]) begin
        `ARP_WAIT_UNTIL(safe_edge(d, 1'b0), 1000, $sformatf("end: debug request %0d may fall", d))
        dbg_set(d, 1'b0);
      end
    end
    for (int j = 0; j < NC; j++) wk_wr(j, arp_ref_wkup::C_CTRL, 32'h0);
    for (int x = NROWD; x < NUM_PD; x++) for (int s = 0; s < NUM_SLOT; s++) set_slot_act(x, s, -1);
    settle("end of the rounds", 40000);
    sys_check("end");
    for (int j = 0; j < NC; j++) begin
      logic [31:0] v;
      env.read(arp_ref_wkup::addr(j, arp_ref_wkup::C_CTRL), v, 1'b0);
      env.read(arp_ref_wkup::addr(j, arp_ref_wkup::C_EVT), v, 1'b0);
    end
    for (int k = 0; k < 3; k++) begin
      logic [31:0] v;
      env.read(16'h4C00 + 16'(4 * k), v, 1'b0);
    end
    irq_clear();
    env.check_status();
    dbg.final_check();
    report();
  endtask

  task report();
    $display("SYS MIX %s: %0d moves, %0d sleeps, %0d system register reads compared", CFG_NAME,
             n_moves, n_sleeps, n_sys_cmp);
    $display("SYS MIX %s: controller %s", CFG_NAME, sys.cov_line());
    $display(
        "SYS MIX %s: timer oneshot %0d periodic %0d late %0d catch-up %0d ns %0d attr-mask %0d",
        CFG_NAME, wk.c_oneshot, wk.c_periodic, wk.c_past, wk.c_catchup, wk.c_ns_match,
        wk.c_attr_mask);
    $display("SYS MIX %s: debug off %0d entry %0d swoff %0d dyn %0d", CFG_NAME, dbg.c_off,
             dbg.c_entry, dbg.c_swoff, dbg.c_dyn);
    $display("SYS MIX %s: new: debug rise above the row (IDLE held, MOVE, ENTER, SLEEP, EXIT) %s",
             CFG_NAME, $sformatf("%0d %0d %0d %0d %0d", c_above[0], c_above[1], c_above[2],
                                 c_above[3], c_above[4]));
    $display("SYS MIX %s: new: debug fall letting a move, entry or exit go %0d", CFG_NAME,
             c_let_go);
    $display("SYS MIX %s: new: debug edges per state %0d %0d %0d %0d %0d", CFG_NAME, c_dbg_st[0],
             c_dbg_st[1], c_dbg_st[2], c_dbg_st[3], c_dbg_st[4]);
    $display("SYS MIX %s: new: requests dropped under the system target %0d, outside %0d",
             CFG_NAME, c_push_drop, c_push_free);
    $display("SYS MIX %s: new: wake input in the request's cycle %0d, wake by the ns line %0d",
             CFG_NAME, c_same_cycle, c_ns_wake);
    $display("SYS MIX %s: system target falls at or after the close of its transition %0d",
             CFG_NAME, sys.n_cut_late);
    check(n_moves > 0 && n_sleeps > 0, "the run made no software move or no sleep");
    check(sys.cov_cause[arp_ref_sys::C_TIMER] > 0, "no timer match woke the system");
    check(c_above[1] + c_above[2] + c_above[3] + c_above[4] > 0,
          "no debug request raised a domain above its row during a move or the handshake");
    check(c_push_drop > 0, "no software request to a domain with the system target");
    check(c_push_free > 0, "no software request to a domain outside the rows in play");
    check(n_sys_cmp > 0, "no system register read was compared");
  endtask
endclass

`undef MIX_PHASE
