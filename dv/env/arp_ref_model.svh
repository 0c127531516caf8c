// Transaction-level reference model of the PMU, from the specification: register effects and
// expected responses, per-domain request queues, own and effective targets, the dependency table
// with its cycle check, request results and the event registers, the expected settled state and
// the register read values.
//
// It predicts from its own state. Each domain holds the set of states the specification allows
// (arp_dom_hyp). Timing is bounded by the specification only: a posted command reaches the
// aon_clk side within its arrival window (arp_ref_cmd_arrival); a transition starts in the design
// after the previous one completed (not before the previous record closed at the pins, plus the
// completion lag of arp_ref_step_timing) and before its first pin activity. When a transition
// closes, every way the design could have started it (which requests had reached the queue,
// whether a child's dependency raise was present: arp_ref_dep_raise) is tried against the record
// (arp_ref_transitions); the states that explain it are kept, the others dropped, and register
// reads (arp_ref_reads) drop the states whose value they contradict. A record that no state
// explains, or a read that matches none, is an error.
//
// This class holds the parts, one concern each, and gives the environment and the tests their
// entry points: register writes (decoded here and passed to the part they concern), reads,
// command completion, closed records, the per-cycle step, and the events a test provokes.
class arp_ref_model;

  arp_reg_model       regs;
  arp_pin_monitor     mon;
  longint             now;  // current aon_clk cycle (kept by the scoreboard)
  longint             por_t;  // cycle of the last power-on reset pin release (kept by the env)
  int unsigned        n_errors;
  int unsigned        n_hyp_drop;  // states dropped at the state limit of a domain
  int unsigned        max_hyp;  // largest number of states of one domain

  // Parts
  arp_ref_cmd_arrival cmds;  // command arrival windows, register port wait states
  arp_ref_dep_table   deps;  // dependency table and its history
  arp_ref_step_timing timing;  // step delays and the completion lag per domain
  arp_ref_dom_states  doms;  // the allowed states of every domain, requests
  arp_ref_dep_raise   dep_raise;  // bounds on dependency raises
  arp_ref_transitions trans;  // closed records against the states, per-cycle completions
  arp_ref_settle      settle;  // expected settled state
  arp_ref_events      evts;  // event and interrupt registers
  arp_ref_reads       reads;  // register read prediction
  arp_ref_dyn_target  dyn;  // own target in dynamic mode
  arp_ref_devch_to    devto;  // device channel timeout registers, IRQ_RAW bit 12
  arp_ref_unit_irq    unit_irq;  // IRQ_RAW bits 6 to 11 from the PLL, DVFS and thermal models
  arp_ref_fclr        fclr;  // fault clear outcomes (PD_FCLR_DONE, PD_FCLR_FAIL, IRQ 13, 14)
  arp_wake_model      wake;  // wake events (PD_WAKE, IRQ_RAW bit 5)
  arp_ref_cluster     clu;  // cluster idle units (cluster range, IRQ_RAW bit 18, the hold)
  arp_ref_wkup        wk;  // wake-up timer (range 10; its wake pulses into the wake events)
  arp_ref_dbg         dbg;  // debug power requests (range 11, the acknowledges, the debug hold)
  arp_ref_sys         sys;  // system power-state controller (range 9, IRQ_RAW bit 20, sys_tgt)

  function new(arp_reg_model regs);
    this.regs = regs;
    cmds      = new(this);
    deps      = new(this);
    timing    = new(this);
    doms      = new(this);
    dep_raise = new(this);
    trans     = new(this);
    settle    = new(this);
    evts      = new(this);
    reads     = new(this);
    dyn       = new(this);
    devto     = new(this);
    unit_irq  = new(this);
    fclr      = new(this);
    wake      = new(this);
    clu       = new(this);
    sys       = new(this);
    evts.add_irq_src(sys);
    reset();
  endfunction

  function void add_irq_src(arp_irq_src src);
    evts.add_irq_src(src);
  endfunction

  function void reset();
    regs.reset();
    doms.reset();
    timing.reset();
    deps.reset();
    cmds.reset();
    evts.reset();
    dyn.reset();
    devto.reset();
    unit_irq.reset();
    fclr.reset();
    n_errors = 0;
    wake.reset();
    clu.reset();
    sys.reset();
    reads.reset();
  endfunction

  function void err(string msg);
    n_errors++;
    $error("MODEL: %s", msg);
  endfunction

  // ---- Commands -----------------------------------------------------------------------------
  function int new_cmd(int dom);
    return cmds.new_cmd(dom);
  endfunction

  function longint cmd_lo(int n);
    return cmds.cmd_lo(n);
  endfunction

  // The command in progress on APB completed (posted, read or checked): its FIFO push.
  function void cmd_completed(int unsigned waits, bit posted, bit is_read);
    cmds.cmd_completed(waits, posted, is_read);
  endfunction

  // The command in progress was abandoned by an APB reset: it may or may not have been pushed.
  function void cmd_aborted();
    cmds.cmd_aborted();
  endfunction

  // ---- Register writes ----------------------------------------------------------------------
  // Expected PSLVERR of a write, and its effect on the model when it is taken. Every write is a
  // command; cmd_completed() follows when it completes on APB.
  function bit write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb);
    arp_reg_model::cls_e         c;
    arp_reg_model::kind_e        k;
    int unsigned                 i;
    logic                 [31:0] bm;
    regs.decode(addr, c, k, i);
    bm = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    // The timer and debug ranges' writes: executed at their strobe by the register model
    if (c inside {arp_reg_model::C_RW, arp_reg_model::C_W1C}) begin
      regs.live_write_taken(addr, data, strb);
    end
    case (c)
      arp_reg_model::C_UNMAPPED, arp_reg_model::C_RO: return 1'b1;
      arp_reg_model::C_RW: begin
        logic [31:0] old_v;
        int          n;
        old_v = regs.get_rw(addr);
        n     = cmds.new_cmd(-1);
        regs.put_rw(addr, data, strb);
        if (k == arp_reg_model::K_PD_WAKE_MASK) wake.mask_written(i, old_v, regs.get_rw(addr), n);
        if (k == arp_reg_model::K_PD_CTRL) dyn.ctrl_written(i, old_v, regs.get_rw(addr), n);
        if (k == arp_reg_model::K_CLK_CFG) reads.clk_cfg_cmd(i, n, regs.get_rw(addr));
        if (k == arp_reg_model::K_RST_CFG) reads.rst_cfg_cmd(i, n, old_v, regs.get_rw(addr));
        if (k == arp_reg_model::K_PD_DLY || k == arp_reg_model::K_DLY_PRESCALE) begin
          timing.dly_written(k, i, addr, old_v, n);
        end
        if (k == arp_reg_model::K_DEVCH_TIMEOUT) devto.timeout_written(old_v, regs.get_rw(addr), n);
        if (k == arp_reg_model::K_CL_CTRL) clu.cfg_written(i, 0, regs.get_rw(addr), n);
        if (k == arp_reg_model::K_CL_MEMBERS) clu.cfg_written(i, 1, regs.get_rw(addr), n);
        if (k == arp_reg_model::K_CL_HYST) clu.cfg_written(i, 2, regs.get_rw(addr), n);
        if (k == arp_reg_model::K_WK_CTRL && regs.get_rw(addr) [0]) sys.timer_enabled(i, n);
        return 1'b0;
      end
      arp_reg_model::C_W1C: begin
        int n;
        n = cmds.new_cmd(-1);
        evts.w1c_written(k, i, data, strb, bm, n);
        if (k == arp_reg_model::K_CL_EVT) clu.evt_cleared(i, data & bm, n);
        if (k == arp_reg_model::K_SYS_EVT) sys.evt_cleared(data & bm, n);
        if (k == arp_reg_model::K_IRQ_RAW && ((data & bm) >> IRQ_CLUSTER & 1)) clu.irq_cleared(n);
        return 1'b0;
      end
      arp_reg_model::C_CMD: begin
        if (strb != 4'hF) return 1'b1;
        case (k)
          arp_reg_model::K_PD_REQ: begin
            if (data[2:0] > 3'd3) return 1'b1;
            doms.push(i, int'(data[1:0]));
          end
          arp_reg_model::K_SYS_RST: begin
            if (data != SYS_RST_KEY) return 1'b1;
            void'(cmds.new_cmd(-1));
          end
          arp_reg_model::K_DVFS_REQ: begin
            if (data[3:0] >= NUM_OPP || data[31:4] != 0) return 1'b1;
            void'(cmds.new_cmd(-1));
          end
          arp_reg_model::K_TH_TRIG: begin
            if (data != TH_TRIG_KEY) return 1'b1;
            void'(cmds.new_cmd(-1));
          end
          arp_reg_model::K_PD_FAULT_CLR: begin
            int n;
            n = cmds.new_cmd(-1);
            if (data[0]) fclr.clear_written(i, n);
          end
          arp_reg_model::K_CL_CMD: begin
            int n;
            n = cmds.new_cmd(-1);
            if (data[0]) clu.count_cleared(i, n);
          end
          arp_reg_model::K_SYS_CMD: begin
            int n;
            n = cmds.new_cmd(-1);
            sys.cmd_written(data, n);
          end
          default: void'(cmds.new_cmd(-1));
        endcase
        return 1'b0;
      end
      arp_reg_model::C_CHECKED: begin
        int n;
        if (strb != 4'hF) return 1'b1;
        n = cmds.new_cmd(-1);
        if (deps.dep_row_refused(i, data)) begin
          deps.dep_refused  = 1'b1;
          evts.irq_other[3] = 1'b1;
          return 1'b1;
        end
        deps.row_written(i, data);
        clu.dep_written(n);
        return 1'b0;
      end
      default:                                        return 1'b1;
    endcase
  endfunction

  // A dependency row write of child c completed on APB: the new row governs from then on.
  function void dep_write_done(int unsigned c);
    deps.dep_write_done(c);
  endfunction

  // ---- Register reads -----------------------------------------------------------------------
  function bit read(logic [15:0] addr, output logic [31:0] v, output logic [31:0] mask);
    return reads.read(addr, v, mask);
  endfunction

  function bit read_done(logic [15:0] addr, logic [31:0] data);
    return reads.read_done(addr, data);
  endfunction

  function void read_post(logic [15:0] addr, int n, output logic [31:0] v,
                          output logic [31:0] mask);
    reads.read_post(addr, n, v, mask);
  endfunction

  // ---- Observations -------------------------------------------------------------------------
  // An observed transition of domain d closed (fault_clr: the record of a fault clear).
  function void observe(arp_dom_record r, bit fault_clr);
    trans.observe(r, fault_clr);
  endfunction

  // Every aon_clk cycle, after the monitor sampled the pins.
  function void tick();
    wake.tick(now, 32'(mon.vif.wake));
    // The timer's wake pulses reach each policy unit's wake input after the wake-input mask
    if (wk != null) wk.wake_edges(wake, now);
    dyn.tick();
    clu.tick();
    sys.tick();
    devto.tick();
    unit_irq.tick();
    fclr.tick();
    trans.tick();
  endfunction

  // ---- Events a test provokes or models -----------------------------------------------------
  function void enter_fault(int unsigned d, int step, int code);
    doms.enter_fault(d, step, code);
  endfunction

  function void fault_clear_refused(int unsigned d);
    doms.fault_clear_refused(d);
  endfunction

  function void fault_report(int unsigned d, int step, int code);
    doms.fault_report(d, step, code);
  endfunction

  function void emergency_off(logic [31:0] mask);
    doms.emergency_off(mask);
  endfunction

  function void freeze(longint t);
    doms.freeze(t);
  endfunction

  function void flush_queue(int unsigned d);
    doms.flush_queue(d);
  endfunction


  // ---- Queries ------------------------------------------------------------------------------
  function int last_target(int unsigned d);
    return doms.last_target(d);
  endfunction

  function int queued(int unsigned d);
    return doms.queued(d);
  endfunction

  // A record of d that came back to ON with nothing switched and no deny may be a transition
  // cancelled before its point of no return: one that started under a cluster hold, or in
  // dynamic mode with PD_CTRL abort enable.
  function bit may_abort(arp_dom_record r);
    bit         mb;
    bit         sr;
    logic [3:0] md;
    clu.hold_window(r.d, doms.last_close_t[r.d], r.t_open, mb, sr, md);
    return mb || dyn.abort_maybe(r.d);
  endfunction

  function bit may_be_held_on(int unsigned d);
    return dep_raise.may_be_held_on(d);
  endfunction

  function bit queues_empty();
    return settle.queues_empty();
  endfunction

  function void final_modes(output int fm[NUM_PD]);
    settle.final_modes(fm);
  endfunction

  function bit hyp_settled(int unsigned d, arp_dom_hyp h);
    return settle.hyp_settled(d, h);
  endfunction

  function string hyp_text(int unsigned d);
    return doms.hyp_text(d);
  endfunction
endclass
