// Reference model of the debug power requests (specification: debug power requests, ports,
// behaviour, registers of range 11). Per power domain d, every aon_clk cycle:
// - the hold (each policy unit's debug hold, the request after its two-flop synchronizer) follows
//   the request pin by two to three cycles from its edge: sampled at the falling edges, once the
//   pin has shown one level in the two samples before a cycle the hold shows that level;
// - the acknowledge: in the cycle after the hold is high and the domain's status shows ON
//   settled (no transition, no FAULT) it rises; it falls in the cycle after the hold is low or
//   the emergency requests the domain OFF; after an emergency fall it rises again only after the
//   hold has been low. Compared at the dbg_pwrup_ack_o pins every cycle, and at the pins an
//   acknowledge high needs the domain's switches ON and its isolation off;
// - DBG_EVT bit d: set in the cycle after the hold's rise, or after the acknowledge's fall to the
//   emergency (the cycle of that fall is left uncompared: the section allows either reading),
//   write one to clear, a set in the cycle of the clear wins; each set has one pulse of interrupt
//   source 22 (the range's event bit d) within two cycles of its cause;
// - the read data of DBG_REQ, DBG_ACK and DBG_EVT in the cycle after each read strobe, and the
//   APB value of each read (split: a non-secure read sees only the fields of non-secure domains).
// The hold is also given to the power reference model, as a raise of the domain to ON
// (hold_sure, hold_maybe), with the times of its edges at the pins' cycle count.
// Power under the hold (the section's rule that nothing below the emergency removes the domain's
// power while the request is high): a transition of d whose record opened at the pins with the
// hold high for four cycles or more (so started under it: a transition in progress at the rise
// completes first) must not turn off a logic or RAM switch segment of d while the hold stays
// high, unless the emergency requested d OFF or d was in FAULT (a software fault clear ends at
// OFF) since the hold rose.
// Cover points of the composition with the other units, from the system and cluster models: a
// request rising while the system is asleep on a domain whose row mode is below ON; a sleep entry
// starting with the hold high on a domain the sleep row takes below ON; a request rising on a
// domain a cluster may hold, and on a member of a cluster whose domain may be held; a request
// rising on a domain in FAULT, FAULT entered under the hold, a FAULT cleared under the hold.
class arp_ref_dbg;
  localparam logic [9:0] OFF_REQ = 10'h000;
  localparam logic [9:0] OFF_ACK = 10'h004;
  localparam logic [9:0] OFF_EVT = 10'h008;
  localparam longint NEVER = -64'sd1000000;

  typedef struct {
    logic [9:0]  off;
    logic [31:0] data;
    longint      t;
    bit          used;
    logic [31:0] dc;    // bits not compared
  } rd_rec_t;

  virtual arp_pmu_intf vif;
  arp_pin_monitor mon;
  arp_ref_model m;  // the power model (system and cluster models), for the cover points
  arp_reg_model regs;
  longint t;  // cycles since the unit's reset release
  bit run;
  // State of the current cycle
  logic [NUM_PD-1:0] ack;
  logic [NUM_PD-1:0] armed;
  logic [NUM_PD-1:0] evt;
  logic [NUM_PD-1:0] evt_dc;  // bit not compared in this cycle
  logic [NUM_PD-1:0] emg_fall;  // the acknowledge fell to the emergency in this cycle
  // Inputs of the last two cycles
  logic [NUM_PD-1:0] req1;
  logic [NUM_PD-1:0] req2;
  logic [NUM_PD-1:0] p_hold;
  logic [NUM_PD-1:0] pp_hold;
  logic [NUM_PD-1:0] p_on;
  logic [NUM_PD-1:0] p_emg;
  bit p_wr;
  bit p_rd;
  logic [9:0] p_addr;
  logic [3:0] p_strb;
  logic [31:0] p_wdata;
  bit x_rd;
  logic [31:0] x_rdata;
  logic [9:0] x_roff;
  logic [31:0] x_rdc;
  rd_rec_t rds[$];
  // Event causes and pulses per domain
  longint cause_t[NUM_PD][$];
  int unsigned n_cause[NUM_PD];
  int unsigned n_pulse[NUM_PD];
  // Hold edges at the pins' cycle count (the power model's raise)
  longint hold_rise_t[NUM_PD];
  longint hold_fall_t[NUM_PD];
  longint now;
  // Counts, errors and cover points
  int unsigned n_errors;
  int unsigned max_print;
  int unsigned n_ack_rise[NUM_PD];
  int unsigned n_ack_fall[NUM_PD];
  longint ack_rise_t[NUM_PD];
  longint ack_fall_t[NUM_PD];
  int unsigned c_off;  // a request rose on a domain settled OFF
  int unsigned c_entry;  // a request rose while the domain was leaving ON
  int unsigned c_swoff;  // software asked for a mode below ON under the hold
  int unsigned c_dyn;  // a request rose on a domain in dynamic mode
  int unsigned c_emerg;  // the acknowledge fell to the emergency
  int unsigned c_sleep;  // a request rose with the system asleep, the row's mode below ON
  int unsigned c_sysentry;  // a sleep entry started with the hold high, the row's mode below ON
  int unsigned c_clu_dom;  // a request rose on a cluster domain that may be held
  int unsigned c_clu_mem;  // a request rose on a member whose cluster domain may be held
  int unsigned c_fault;  // a request rose on a domain in FAULT
  int unsigned c_fault_in;  // FAULT entered under the hold
  int unsigned c_fclr;  // FAULT cleared under the hold
  // Power under the hold
  arp_dom_record last_rec[NUM_PD];
  bit rec_held[NUM_PD];  // the open record started under the hold
  bit excused[NUM_PD];  // emergency or FAULT since the hold rose
  logic [NUM_PD-1:0] p_fault;
  int p_sys_st;

  function new(virtual arp_pmu_intf vif, arp_reg_model regs);
    this.vif   = vif;
    this.regs  = regs;
    n_errors   = 0;
    max_print  = 50;
    c_off      = 0;
    c_entry    = 0;
    c_swoff    = 0;
    c_dyn      = 0;
    c_emerg    = 0;
    c_sleep    = 0;
    c_sysentry = 0;
    c_clu_dom  = 0;
    c_clu_mem  = 0;
    c_fault    = 0;
    c_fault_in = 0;
    c_fclr     = 0;
    for (int d = 0; d < NUM_PD; d++) begin
      hold_rise_t[d] = NEVER;
      hold_fall_t[d] = NEVER;
      last_rec[d]    = null;
      rec_held[d]    = 1'b0;
      excused[d]     = 1'b0;
    end
    p_fault  = '0;
    p_sys_st = 0;
    now      = 0;
    reset();
  endfunction

  function void reset();
    run      = 1'b0;
    t        = 0;
    ack      = '0;
    armed    = '1;
    evt      = '0;
    evt_dc   = '0;
    emg_fall = '0;
    req1     = '0;
    req2     = '0;
    p_hold   = '0;
    pp_hold  = '0;
    p_on     = '0;
    p_emg    = '0;
    p_wr     = 1'b0;
    p_rd     = 1'b0;
    x_rd     = 1'b0;
    rds.delete();
    for (int d = 0; d < NUM_PD; d++) begin
      cause_t[d].delete();
      n_cause[d]    = 0;
      n_pulse[d]    = 0;
      n_ack_rise[d] = 0;
      n_ack_fall[d] = 0;
      ack_rise_t[d] = NEVER;
      ack_fall_t[d] = NEVER;
    end
  endfunction

  function void fail(string msg);
    n_errors++;
    if (n_errors <= max_print) $error("DBG MODEL cycle %0d (%t): %s", t, $realtime, msg);
  endfunction

  function logic [31:0] reg_value(logic [9:0] off);
    case (off)
      OFF_REQ: return 32'(p_hold);
      OFF_ACK: return 32'(ack);
      OFF_EVT: return 32'(evt);
      default: return '0;
    endcase
  endfunction

  // One aon_clk cycle at its falling edge (pin_t: the pins' cycle count, for the power model).
  function void tick(longint pin_t);
    logic [NUM_PD-1:0] hold;
    logic [NUM_PD-1:0] on;
    logic [NUM_PD-1:0] ack_n;
    logic [NUM_PD-1:0] clr;
    now  = pin_t;
    hold = vif.dbg_hold;
    if (vif.wk_rst_n !== 1'b1) begin
      reset();
      return;
    end
    if (!run) begin
      run = 1'b1;
    end else begin
      t++;
      // Read data of the last cycle's strobe (registers of the last cycle)
      x_rd = p_rd;
      if (p_rd) begin
        x_rdata = reg_value(p_addr);
        x_roff  = p_addr;
        x_rdc   = (p_addr == OFF_EVT) ? 32'(evt_dc) : 32'd0;
        rds.push_back('{p_addr, x_rdata, t, 1'b0, x_rdc});
        if (rds.size() > 64) void'(rds.pop_front());
      end
      // The facts of the last cycle for the register model's live registers of range 11: hold,
      // acknowledge, the causes that set DBG_EVT in this cycle, the bits left open, the strobe
      if (regs != null) begin
        regs.dbg_cycle(32'(p_hold), 32'(ack), 32'((p_hold & ~pp_hold) | emg_fall), 32'(evt_dc),
                       p_rd, p_wr, p_addr);
      end
      // Acknowledge and its rearm
      ack_n = p_hold & ~p_emg & (ack | (p_on & armed));
      for (int d = 0; d < NUM_PD; d++) begin
        if (!p_hold[d]) armed[d] = 1'b1;
        else if (p_emg[d]) armed[d] = 1'b0;
      end
      // Events: the hold's rise of the last cycle; an emergency fall of the last cycle (its own
      // cycle was left uncompared)
      clr = '0;
      if (p_wr && p_addr == OFF_EVT) clr = NUM_PD'(p_wdata & arp_ref_wkup::bmask(p_strb));
      if (p_wr && p_addr != OFF_EVT) begin
        fail($sformatf("write strobe at offset 0x%03h of range 11: not a writable register", p_addr
             ));
      end
      evt    = (evt & ~clr) | (p_hold & ~pp_hold) | emg_fall;
      evt_dc = '0;
      for (int d = 0; d < NUM_PD; d++) begin
        if (p_hold[d] && !pp_hold[d]) add_cause(d);
      end
      emg_fall = ack & ~ack_n & p_emg & p_hold;
      for (int d = 0; d < NUM_PD; d++) begin
        if (emg_fall[d]) begin
          evt_dc[d] = 1'b1;
          add_cause(d);
          c_emerg++;
        end
        if (ack_n[d] && !ack[d]) begin
          n_ack_rise[d]++;
          ack_rise_t[d] = now;
        end
        if (!ack_n[d] && ack[d]) begin
          n_ack_fall[d]++;
          ack_fall_t[d] = now;
        end
      end
      ack = ack_n;
    end
    compare(hold);
    held_power(hold);
    compose_cover(hold);
    // Inputs of this cycle
    for (int d = 0; d < NUM_PD; d++) begin
      on[d] = vif.pd_cur_mode[d] == 2'd3 && vif.pd_busy[d] === 1'b0 && vif.pd_fault[d] === 1'b0;
      if (hold[d] && !p_hold[d]) begin
        hold_rise_t[d] = now;
        if (vif.pd_cur_mode[d] == 2'd0 && !vif.pd_busy[d]) c_off++;
        if (vif.pd_cur_mode[d] == 2'd3 && vif.pd_busy[d]) c_entry++;
        if (regs.get_rw(regs.pd_addr(d, PD_CTRL)) [0]) c_dyn++;
      end
      if (!hold[d] && p_hold[d]) hold_fall_t[d] = now;
    end
    for (int d = 0; d < NUM_PD; d++) p_fault[d] = vif.pd_fault[d] === 1'b1;
    req2    = req1;
    req1    = vif.dbg_req;
    pp_hold = p_hold;
    p_hold  = hold;
    p_on    = on;
    p_emg   = vif.emg_off;
    p_wr    = vif.ur_wr[1];
    p_rd    = vif.ur_rd[1];
    p_addr  = vif.ur_addr[1];
    p_strb  = vif.ur_strb[1];
    p_wdata = vif.ur_wdata[1];
  endfunction

  // Power under the hold: no switch segment of d turned off by a transition started under it.
  function void held_power(logic [NUM_PD-1:0] hold);
    if (mon == null || !mon.active) return;
    for (int d = 0; d < NUM_PD; d++) begin
      if (!hold[d]) begin
        excused[d]  = 1'b0;
        rec_held[d] = 1'b0;
        continue;
      end
      if (vif.emg_off[d] !== 1'b0 || vif.pd_fault[d] !== 1'b0 || p_emg[d] || p_fault[d]) begin
        excused[d] = 1'b1;
      end
      if (mon.rec[d] != null && mon.rec[d] != last_rec[d]) begin
        rec_held[d] = p_hold[d] && hold_rise_t[d] + 4 <= mon.rec[d].t_open;
      end
      if (rec_held[d] && !excused[d] &&
          ((mon.p_lgc_en[d] & ~mon.c_lgc_en[d]) != 0 || (mon.p_ram_en[d] & ~mon.c_ram_en[d]) != 0))
          begin
        fail($sformatf(
             {
               "PD%0d: SAFETY: a switch segment turned off under the debug request ",
               "(logic %b->%b, RAM %b->%b, hold since cycle %0d)"
             },
             d,
             mon.p_lgc_en[d],
             mon.c_lgc_en[d],
             mon.p_ram_en[d],
             mon.c_ram_en[d],
             hold_rise_t[d]
             ));
      end
      if (mon.rec[d] == null) rec_held[d] = 1'b0;
      last_rec[d] = mon.rec[d];
    end
  endfunction

  // Cover points of the debug hold with the system state, the cluster hold and FAULT.
  function void compose_cover(logic [NUM_PD-1:0] hold);
    int st;
    if (m == null) return;
    st = m.sys.st;
    for (int d = 0; d < NUM_PD; d++) begin
      if (hold[d] && !p_hold[d]) begin
        if (st == arp_ref_sys::ST_SLEEP && m.sys.act[d] && m.sys.tgt[d] < 3) c_sleep++;
        if (vif.pd_fault[d] === 1'b1) c_fault++;
        if (m.clu.hold_now(d) != -1) c_clu_dom++;
        for (int k = 0; k < NUM_CLUSTER; k++) begin
          logic [31:0] ctl;
          logic [31:0] mem;
          ctl = m.clu.c_new[k][0];
          mem = m.clu.c_new[k][1];
          if (ctl[0] && mem[d] && ctl[12:8] < NUM_PD && m.clu.hold_now(int'(ctl[12:8])) != -1)
            c_clu_mem++;
        end
      end
      if (hold[d] && p_hold[d] && vif.pd_fault[d] === 1'b1 && !p_fault[d]) c_fault_in++;
      if (hold[d] && p_hold[d] && vif.pd_fault[d] === 1'b0 && p_fault[d]) c_fclr++;
      if (st == arp_ref_sys::ST_ENTER && p_sys_st != arp_ref_sys::ST_ENTER && hold[d] &&
          m.sys.act[d] && m.sys.tgt[d] < 3)
        c_sysentry++;
    end
    p_sys_st = st;
  endfunction

  function void add_cause(int unsigned d);
    n_cause[d]++;
    cause_t[d].push_back(t);
    if (cause_t[d].size() > 8) void'(cause_t[d].pop_front());
  endfunction

  function void compare(logic [NUM_PD-1:0] hold);
    logic [31:0] pe;
    for (int d = 0; d < NUM_PD; d++) begin
      // Synchronizer: a level the pin showed in both samples before this cycle
      if (run && t >= 2 && req1[d] == req2[d] && hold[d] !== req1[d]) begin
        fail($sformatf(
             "PD%0d: debug hold %b while the request pin was %b for two cycles", d, hold[d], req1[d]
             ));
      end
      if (vif.dbg_ack[d] !== ack[d]) begin
        fail($sformatf(
             "PD%0d: dbg_pwrup_ack_o %b, expected %b (hold %b, status ON settled %b, %s)",
             d,
             vif.dbg_ack[d],
             ack[d],
             p_hold[d],
             p_on[d],
             $sformatf(
                 "emergency %b, rearmed %b", p_emg[d], armed[d]
             )
             ));
      end
      if (mon != null && mon.active && vif.dbg_ack[d] === 1'b1 &&
          (mon.c_tup[d] != arp_pin_monitor::TUP_ON || mon.c_iso[d])) begin
        fail($sformatf("PD%0d: acknowledge high while the domain is not ON at the pins", d));
      end
    end
    if (x_rd) begin
      if (((vif.ur_rdata[1] ^ x_rdata) & ~x_rdc) != 0 || $isunknown(vif.ur_rdata[1])) begin
        fail($sformatf(
             "read data of offset 0x%03h: 0x%08h, expected 0x%08h", x_roff, vif.ur_rdata[1], x_rdata
             ));
      end
    end
    // Event pulses of source 22: each within two cycles of a cause
    pe = vif.ur_evt[1];
    if ((pe >> NUM_PD) != 0) fail($sformatf("range event bits 0x%08h past NUM_PD", pe));
    for (int d = 0; d < NUM_PD; d++) begin
      bit ok;
      if (pe[d] !== 1'b1) continue;
      n_pulse[d]++;
      ok = 1'b0;
      foreach (cause_t[d][i]) if (t - cause_t[d][i] >= -1 && t - cause_t[d][i] <= 2) ok = 1'b1;
      if (!ok) fail($sformatf("PD%0d: DBG event pulse with no request rise or emergency fall", d));
    end
  endfunction

  // ---- For the power reference model ---------------------------------------------------------
  // The hold was high throughout [t0, now] (with a margin of two cycles for the policy unit)
  function bit hold_sure(int unsigned d, longint t0);
    return p_hold[d] && hold_rise_t[d] + 2 <= t0;
  endfunction

  // The hold may have been in force at some time in [t0, now]
  function bit hold_maybe(int unsigned d, longint t0);
    return p_hold[d] || hold_fall_t[d] + 2 >= t0;
  endfunction

  function bit hold_now(int unsigned d);
    return p_hold[d];
  endfunction

  // Software wrote a request for mode m of domain d (cover point: a mode below ON under the hold)
  function void note_sw_req(int unsigned d, int m);
    if (m < 3 && p_hold[d]) c_swoff++;
  endfunction

  // The APB read of offset off in range 11 returned data; vis: the fields the access sees
  function void check_apb(logic [9:0] off, logic [31:0] data, logic [31:0] vis);
    for (int i = rds.size() - 1; i >= 0; i--) begin
      if (rds[i].off == off && !rds[i].used) begin
        rds[i].used = 1'b1;
        if (((data ^ (rds[i].data & vis)) & ~rds[i].dc) != 0) begin
          fail($sformatf(
               "APB read of offset 0x%03h: 0x%08h, expected 0x%08h (visible 0x%08h)",
               off,
               data,
               rds[i].data & vis,
               vis
               ));
        end
        return;
      end
    end
    if (vis != 0)
      fail($sformatf("APB read of offset 0x%03h: no read strobe reached range 11", off));
  endfunction

  // End of test: one event pulse per cause
  function void final_check();
    for (int d = 0; d < NUM_PD; d++) begin
      if (n_pulse[d] != n_cause[d]) begin
        fail($sformatf(
             "PD%0d: %0d DBG event pulses for %0d request rises and emergency falls",
             d,
             n_pulse[d],
             n_cause[d]
             ));
      end
    end
  endfunction
endclass
