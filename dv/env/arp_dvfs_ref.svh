// Reference model of the DVFS controllers (specification: DVFS controller), one per DVFS domain:
// requested index, cap and emergency (from the thermal reference), effective target, the point
// of the last acknowledged voltage (volt) and of the frequency in use (freq), and the step rule
// (voltage up, then frequency, then voltage down, evaluated again after every step). It follows
// the steps at the pins and hooks (regulator handshakes, the divider command, the PLL relock
// through the PLL reference model) and checks that each step is the one the rule chooses for an
// effective target of the last few cycles (a request reaches the controller a few cycles after
// its APB write completes), with the table entry read when the step starts; the settle time;
// FAULT on a regulator timeout and the re-apply after a fault clear; the done event; and
// DVFS_STATUS in settled states. Voltage up is decided against the code acknowledged at the pins
// (the table's code of the voltage point until one is). A relock that the PLL manager answers at
// once (the PLL OFF or in ERROR: the setting is stored) is not seen at the pins: with the PLL OFF
// the step goes on with its divider command, in ERROR it ends in FAULT (predicted when the relock
// comes first, taken at the divider's acknowledge when the divider goes first). Times are aon_clk
// cycles.
class arp_dvfs_ref;
  // Event bit positions (specification: registers of the range)
  localparam int unsigned E_DVFS_EVT_DONE = 0;
  localparam int unsigned E_DVFS_EVT_FAULT = 1;
  typedef enum int {
    S_IDLE    = 0,
    S_VREG    = 1,  // regulator handshake in progress (request to acknowledge low)
    S_FREQ    = 3,  // frequency step (divider and / or relock)
    S_FAULT   = 5,
    S_RECOVER = 6   // fault clear: request released, waiting for the acknowledge low
  } st_e;

  typedef enum int {
    K_NONE,
    K_VUP,
    K_FREQ,
    K_VDOWN,
    K_AVS     // an AVS step: a voltage step at the target, volt_opp unchanged, no done event
  } kind_e;

  localparam int unsigned WIN = 16;  // cycles a superseded target stays a candidate
  localparam int unsigned IDLE_LIMIT = 64;  // cycles allowed from a new target to its first step

  arp_pdt_regs regs;
  arp_pll_ref pll;
  string tag;
  int req[NUM_DVFS];
  int cap[NUM_DVFS];
  int thr_cap[NUM_DVFS];  // energy budget throttle cap (the controller takes the lower cap)
  bit emerg;
  int volt[NUM_DVFS];
  int freq[NUM_DVFS];
  st_e st[NUM_DVFS];
  kind_e kind[NUM_DVFS];
  int step_tgt[NUM_DVFS];
  bit recov[NUM_DVFS];  // re-applying the current point after a fault clear
  bit any_step[NUM_DVFS];  // a step ran since the target was last reached
  bit div_done[NUM_DVFS];
  bit relock_need[NUM_DVFS];
  bit relock_first[NUM_DVFS];
  bit relock_done[NUM_DVFS];
  bit owned[NUM_DVFS];  // a divider command has taken the ratio of the clocks
  int cur_m1[NUM_DVFS];  // ratio minus one in use, once owned (the entry read at its step's start)
  int step_m1[NUM_DVFS];  // ratio minus one of the frequency step in progress
  bit div_sent[NUM_DVFS];  // the step's divider command was seen, not yet acknowledged
  int hist_v[NUM_DVFS][$];  // effective targets of the last WIN cycles
  longint hist_t[NUM_DVFS][$];
  longint t_state[NUM_DVFS];
  longint t_vend[NUM_DVFS];  // regulator acknowledge fell (settle starts)
  longint t_tgt[NUM_DVFS];  // the effective target last changed
  logic vreq_q[NUM_DVFS];
  logic vack_q[NUM_DVFS];
  logic dreq_q[NUM_DVFS];
  logic dack_q[NUM_DVFS];
  logic fb_q[NUM_DVFS];
  logic [7:0] vcode_step[NUM_DVFS];
  bit rail_known[NUM_DVFS];
  bit ack_valid[NUM_DVFS];  // rail at the last acknowledged code (cleared by a timeout)
  logic [7:0] rail[NUM_DVFS];  // last acknowledged code
  logic [1:0] evt[NUM_DVFS];  // DVFS_EVT bits expected set
  int unsigned n_steps[NUM_DVFS];
  int unsigned n_vsteps[NUM_DVFS];
  int unsigned n_fsteps[NUM_DVFS];
  int unsigned n_done[NUM_DVFS];
  int unsigned n_fault[NUM_DVFS];
  string log[NUM_DVFS][$];  // steps seen, in order ("V3", "F3", ...)
  longint t_skip[NUM_DVFS];  // a voltage step to the code on the pins was taken as skipped
  logic [7:0] skip_code[NUM_DVFS];
  bit irq;
  int unsigned n_irq;  // events that set IRQ_DVFS since reset
  longint now;
  int unsigned n_errors;
  // AVS reference model (specification: DVFS controller, voltage codes and AVS step): when
  // attached, the codes are the points' effective codes and a regulator step at the target
  // with an AVS request pending is the AVS step
  arp_avs_ref avs;
  int unsigned n_avs_steps[NUM_DVFS];

  function new(arp_pdt_regs regs, arp_pll_ref pll);
    this.regs = regs;
    this.pll  = pll;
    avs       = null;
    tag       = "DVFS REF";
    reset();
  endfunction

  function void reset();
    emerg = 1'b0;
    for (int k = 0; k < NUM_DVFS; k++) begin
      req[k]          = 0;
      cap[k]          = NUM_OPP - 1;
      thr_cap[k]      = NUM_OPP - 1;
      volt[k]         = 0;
      freq[k]         = 0;
      st[k]           = S_IDLE;
      kind[k]         = K_NONE;
      step_tgt[k]     = 0;
      recov[k]        = 1'b0;
      any_step[k]     = 1'b0;
      div_done[k]     = 1'b0;
      relock_need[k]  = 1'b0;
      relock_first[k] = 1'b0;
      relock_done[k]  = 1'b0;
      owned[k]        = 1'b0;
      cur_m1[k]       = 0;
      step_m1[k]      = 0;
      div_sent[k]     = 1'b0;
      hist_v[k].delete();
      hist_t[k].delete();
      t_state[k]    = 0;
      t_vend[k]     = -1000;
      t_tgt[k]      = 0;
      vreq_q[k]     = 1'b0;
      vack_q[k]     = 1'b0;
      dreq_q[k]     = 1'b0;
      dack_q[k]     = 1'b0;
      fb_q[k]       = 1'b0;
      vcode_step[k] = 8'h00;
      rail_known[k] = 1'b0;
      ack_valid[k]  = 1'b0;
      rail[k]       = 8'h00;
      evt[k]        = 2'b00;
      n_steps[k]    = 0;
      n_vsteps[k]   = 0;
      n_fsteps[k]   = 0;
      n_done[k]     = 0;
      n_fault[k]    = 0;
      log[k].delete();
      t_skip[k]      = -1000;
      skip_code[k]   = 8'h00;
      n_avs_steps[k] = 0;
    end
    irq      = 1'b0;
    n_irq    = 0;
    now      = 0;
    n_errors = 0;
  endfunction

  function void err(int unsigned k, string msg);
    n_errors++;
    $error("%s: domain %0d (volt %0d freq %0d target %0d, %s): %s", tag, k, volt[k], freq[k], eff(k
           ), st[k].name(), msg);
  endfunction

  // ---- Table and timing (register model) ----------------------------------------------------
  function logic [7:0] vcode(int unsigned k, int i);
    if (avs != null) return avs.eff_code(k, i, regs.get_rw(regs.opp_addr(k, i)) [7:0]);
    return regs.get_rw(regs.opp_addr(k, i)) [7:0];
  endfunction

  // Lowest rail code at which point i's frequency is allowed: its code; with AVS, its vmin
  // below its effective code when software programmed one (specification: DVFS controller, AVS
  // step; a vmin of 0, the reset value, keeps the code as the floor)
  function logic [7:0] vfloor(int unsigned k, int i);
    logic [7:0] v;
    v = vcode(k, i);
    if (avs != null && avs.vmin(k, i) != 0 && avs.vmin(k, i) < int'(v)) v = 8'(avs.vmin(k, i));
    return v;
  endfunction

  // A regulator step to code at the target with the AVS step request pending: the AVS step
  function bit avs_step_now(int unsigned k, logic [7:0] code);
    if (avs == null || !at_target(k) || emerg) return 1'b0;
    return avs.vif.avs_req[k] === 1'b1 && avs.vif.avs_ack[k] !== 1'b1 && code == vcode(k, eff(k));
  endfunction

  function logic [7:0] pcfg(int unsigned k, int i);
    return regs.get_rw(regs.opp_addr(k, i)) [15:8];
  endfunction

  function int unsigned div_m1(int unsigned k, int i);
    return regs.get_rw(regs.opp_addr(k, i)) [19:16];
  endfunction

  function int unsigned settle(int unsigned k);
    return regs.get_rw(regs.dvfs_addr(k, arp_pdt_regs::DVFS_TIMING)) [15:0];
  endfunction

  function int unsigned timeout(int unsigned k);
    return regs.get_rw(regs.dvfs_addr(k, arp_pdt_regs::DVFS_TIMING)) [31:16];
  endfunction

  // ---- Targets ------------------------------------------------------------------------------
  function int eff(int unsigned k);
    int c;
    if (emerg) return 0;
    c = (thr_cap[k] < cap[k]) ? thr_cap[k] : cap[k];
    return (req[k] < c) ? req[k] : c;
  endfunction

  function void note_target(int unsigned k, int old_t);
    if (eff(k) != old_t) begin
      hist_v[k].push_back(old_t);
      hist_t[k].push_back(now);
      t_tgt[k] = now;
    end
  endfunction

  function void set_req(int unsigned k, int r);
    int o;
    o      = eff(k);
    req[k] = r;
    note_target(k, o);
  endfunction

  function void set_cap(int unsigned k, int c);
    int o;
    o      = eff(k);
    cap[k] = c;
    note_target(k, o);
  endfunction

  function void set_thr_cap(int unsigned k, int c);
    int o;
    o          = eff(k);
    thr_cap[k] = c;
    note_target(k, o);
  endfunction

  function void set_emerg(bit e);
    int o[NUM_DVFS];
    for (int k = 0; k < NUM_DVFS; k++) o[k] = eff(k);
    emerg = e;
    for (int k = 0; k < NUM_DVFS; k++) note_target(k, o[k]);
  endfunction

  // Targets the controller may be acting on now: the current one and those of the last WIN
  // cycles
  function void cands(int unsigned k, ref int q[$]);
    q.delete();
    q.push_back(eff(k));
    while (hist_t[k].size() > 0 && now - hist_t[k][0] > WIN) begin
      void'(hist_t[k].pop_front());
      void'(hist_v[k].pop_front());
    end
    foreach (hist_v[k][i]) q.push_back(hist_v[k][i]);
  endfunction

  // The code at the pins: the code last acknowledged; while none is (after reset or a regulator
  // timeout), the table's code of the voltage point
  function logic [7:0] code_at_pins(int unsigned k);
    return ack_valid[k] ? rail[k] : vcode(k, volt[k]);
  endfunction

  // The step the rule chooses for target t
  function kind_e choose(int unsigned k, int t);
    if (volt[k] == t && freq[k] == t) return K_NONE;
    if (vcode(k, t) > code_at_pins(k)) return K_VUP;
    if (freq[k] != t) return K_FREQ;
    return K_VDOWN;
  endfunction

  // The controller is at rest at the target (volt = freq = target, no step)
  function bit at_target(int unsigned k);
    return st[k] == S_IDLE && volt[k] == eff(k) && freq[k] == eff(k);
  endfunction

  // emg_done of the specification
  function bit emg_done(int unsigned k);
    return emerg && ((st[k] == S_IDLE && volt[k] == 0 && freq[k] == 0) || st[k] == S_FAULT);
  endfunction

  function void set_evt(int unsigned k, int unsigned b);
    evt[k][b] = 1'b1;
    irq       = 1'b1;
    n_irq++;
  endfunction

  function void fault_clear(int unsigned k);
    if (st[k] == S_FAULT) begin
      st[k]      = S_RECOVER;
      t_state[k] = now;
      recov[k]   = 1'b1;
    end
  endfunction

  function void step_end(int unsigned k);
    st[k]      = S_IDLE;
    kind[k]    = K_NONE;
    t_state[k] = now;
    if (volt[k] == eff(k) && freq[k] == eff(k) && any_step[k] && !recov[k]) begin
      any_step[k] = 1'b0;
      n_done[k]++;
      set_evt(k, E_DVFS_EVT_DONE);
    end
  endfunction

  // The domain's PLL answers a relock at once, storing the setting: OFF (ok) or ERROR (not ok)
  function bit pll_idle(int unsigned k);
    return pll.st[dvfs_pll(k)] == arp_pll_ref::P_OFF || pll.st[dvfs_pll(k)] == arp_pll_ref::P_ERROR;
  endfunction

  // Start of a frequency step seen at the hooks: the step to a candidate target t
  function void freq_start(int unsigned k, bit by_div, int unsigned m1);
    int    q     [$];
    bit    found;
    string s;
    found = 1'b0;
    cands(k, q);
    foreach (q[i]) begin
      int t;
      bit rl;
      t = recov[k] ? freq[k] : q[i];
      if (!recov[k] && choose(k, t) != K_FREQ) continue;
      if (pll_idle(k)) begin
        // A relock is answered at once and not seen: the divider command is the first thing seen
        // of the step, which comes first with a relock only when the ratio grows (the relock
        // follows it); otherwise a relock went first, and in ERROR ended the step in FAULT
        bit grow;
        bit in_err;
        rl     = pcfg(k, t) != pll.cfg_use[dvfs_pll(k)];
        grow   = div_m1(k, t) > div_m1(k, freq[k]);
        in_err = pll.st[dvfs_pll(k)] == arp_pll_ref::P_ERROR;
        if (!by_div || m1 != div_m1(k, t) || (rl && !grow && in_err)) continue;
        found           = 1'b1;
        step_tgt[k]     = t;
        step_m1[k]      = div_m1(k, t);
        relock_need[k]  = rl && grow;
        relock_first[k] = rl && !grow;
        if (rl) pll.dvfs_request(dvfs_pll(k), pcfg(k, t));
        break;
      end
      rl = pcfg(k, t) != pll.cfg_use[dvfs_pll(k)] || pll.st[dvfs_pll(k)] != arp_pll_ref::P_LOCKED;
      // With a relock the divider goes first only when the new ratio is larger
      if (by_div && (m1 != div_m1(k, t))) continue;
      if (by_div && rl && !(div_m1(k, t) > div_m1(k, freq[k]))) continue;
      if (!by_div && (!rl || div_m1(k, t) > div_m1(k, freq[k]))) continue;
      found           = 1'b1;
      step_tgt[k]     = t;
      step_m1[k]      = div_m1(k, t);
      relock_need[k]  = rl && pll.st[dvfs_pll(k)] == arp_pll_ref::P_LOCKED;
      relock_first[k] = !by_div;
      break;
    end
    // The re-apply after a fault clear: the voltage step to the frequency point's code is taken
    // at once when that code is the one last acknowledged
    if (recov[k] && volt[k] != freq[k]) begin
      if (ack_valid[k] && vcode(k, freq[k]) == rail[k]) volt[k] = freq[k];
      else err(k, "frequency re-apply before the voltage re-apply");
    end
    s = by_div ? $sformatf("divider command (ratio %0d)", m1 + 1) : "PLL relock";
    if (!found) begin
      err(k, $sformatf("unexpected frequency step: %s", s));
      step_tgt[k]     = eff(k);
      step_m1[k]      = div_m1(k, eff(k));
      relock_need[k]  = !by_div;
      relock_first[k] = !by_div;
    end
    if (now - t_vend[k] < settle(k) && t_vend[k] >= 0) begin
      err(k, $sformatf(
          "frequency step %0d cycles after the regulator acknowledge fell, %s %0d",
          now - t_vend[k],
          "settle",
          settle(
              k
          )
          ));
    end
    st[k]          = S_FREQ;
    kind[k]        = K_FREQ;
    div_done[k]    = 1'b0;
    div_sent[k]    = by_div;
    relock_done[k] = 1'b0;
    t_state[k]     = now;
    any_step[k]    = 1'b1;
    n_steps[k]++;
    n_fsteps[k]++;
    log[k].push_back($sformatf("F%0d", step_tgt[k]));
    if (relock_need[k] && !pll_idle(k)) pll.dvfs_request(dvfs_pll(k), pcfg(k, step_tgt[k]));
  endfunction

  // A frequency step whose relock comes first while the PLL is in ERROR: the relock is answered
  // at once with ok low, so the step ends in FAULT with nothing seen at the pins. True when the
  // rule starts such a step now (target stable, the previous step and its settle time over).
  function bit relock_fault_now(int unsigned k);
    int t;
    bit in_err;
    in_err = pll.st[dvfs_pll(k)] == arp_pll_ref::P_ERROR;
    if (!in_err || now - t_state[k] <= settle(k) + 4 || now - t_tgt[k] <= 6) return 1'b0;
    if (recov[k]) begin
      // The re-apply's frequency step, once its voltage step is done
      if (volt[k] != freq[k]) return 1'b0;
      t = freq[k];
    end else begin
      t = eff(k);
      if (choose(k, t) != K_FREQ) return 1'b0;
    end
    return pcfg(k, t) != pll.cfg_use[dvfs_pll(k)] && !(div_m1(k, t) > div_m1(k, freq[k]));
  endfunction

  function void enter_fault(int unsigned k);
    n_fault[k]++;
    set_evt(k, E_DVFS_EVT_FAULT);
    st[k]      = S_FAULT;
    t_state[k] = now;
  endfunction

  function void volt_start(int unsigned k, logic [7:0] code);
    int q     [$];
    bit found;
    found = 1'b0;
    if (recov[k]) begin
      step_tgt[k] = freq[k];
      found       = code == vcode(k, freq[k]);
    end else begin
      cands(k, q);
      foreach (q[i]) begin
        kind_e c;
        c = choose(k, q[i]);
        if ((c == K_VUP || c == K_VDOWN) && vcode(k, q[i]) == code) begin
          found       = 1'b1;
          step_tgt[k] = q[i];
          kind[k]     = c;
          break;
        end
      end
    end
    if (!found) begin
      err(k, $sformatf(
          "unexpected regulator step to code 0x%02h%s", code, recov[k] ? " (fault re-apply)" : ""));
      step_tgt[k] = eff(k);
    end
    if (now - t_vend[k] < settle(k) && t_vend[k] >= 0) begin
      err(k, $sformatf(
          "regulator step %0d cycles after the previous acknowledge fell, %s %0d",
          now - t_vend[k],
          "settle",
          settle(
              k
          )
          ));
    end
    vcode_step[k] = code;
    st[k]         = S_VREG;
    t_state[k]    = now;
    any_step[k]   = 1'b1;
    n_steps[k]++;
    n_vsteps[k]++;
    log[k].push_back($sformatf("V%0d", step_tgt[k]));
  endfunction

  // A fallback request of PLL p from LOCKED with no loss and no software request: a relock
  function bit relock_cause(int unsigned p);
    return pll.st[p] == arp_pll_ref::P_LOCKED && !pll.loss_seen[p] && !pll.sw_pend[p];
  endfunction

  // ---- Per-cycle observation ----------------------------------------------------------------
  function void tick(longint t, logic [NUM_DVFS-1:0] vreq, logic [NUM_DVFS-1:0] vack,
                     logic [NUM_DVFS-1:0][7:0] vcode_pin);
    now = t;
    for (int k = 0; k < NUM_DVFS; k++) begin
      bit vrise;
      bit vfall;
      bit arise;
      bit afall;
      bit drise;
      bit dack_rise;
      bit fbrise;
      int p;
      p         = dvfs_pll(k);
      vrise     = vreq[k] === 1'b1 && vreq_q[k] !== 1'b1;
      vfall     = vreq[k] !== 1'b1 && vreq_q[k] === 1'b1;
      arise     = vack[k] === 1'b1 && vack_q[k] !== 1'b1;
      afall     = vack[k] !== 1'b1 && vack_q[k] === 1'b1;
      drise     = arp_pdt_probe_pkg::div_req[k] === 1'b1 && dreq_q[k] !== 1'b1;
      dack_rise = arp_pdt_probe_pkg::div_ack[k] === 1'b1 && dack_q[k] !== 1'b1;
      fbrise    = arp_pdt_probe_pkg::fb_req[p] === 1'b1 && fb_q[k] !== 1'b1;
      if (arise) begin
        rail[k]       = vcode_pin[k];
        rail_known[k] = 1'b1;
        ack_valid[k]  = 1'b1;
      end
      case (st[k])
        S_IDLE: begin
          if (vrise && now - t_skip[k] < 8 && vcode_pin[k] == skip_code[k]) begin
            // The specification takes a step to the code last acknowledged at once
            err(k, $sformatf(
                "regulator handshake to code 0x%02h, the code already acknowledged", vcode_pin[k]));
            vcode_step[k] = vcode_pin[k];
            step_tgt[k]   = volt[k];
            st[k]         = S_VREG;
            t_state[k]    = now;
          end else if (vrise && avs_step_now(k, vcode_pin[k])) begin
            vcode_step[k] = vcode_pin[k];
            step_tgt[k]   = eff(k);
            kind[k]       = K_AVS;
            st[k]         = S_VREG;
            t_state[k]    = now;
            n_avs_steps[k]++;
            log[k].push_back($sformatf("A%0d", eff(k)));
          end else if (vrise) volt_start(k, vcode_pin[k]);
          else if (drise) freq_start(k, 1'b1, arp_pdt_probe_pkg::div_m1[k]);
          else if (fbrise && relock_cause(p)) freq_start(k, 1'b0, 0);
          else if (relock_fault_now(k)) begin
            step_tgt[k] = recov[k] ? freq[k] : eff(k);
            any_step[k] = 1'b1;
            n_steps[k]++;
            n_fsteps[k]++;
            log[k].push_back($sformatf("F%0d", step_tgt[k]));
            pll.dvfs_request(p, pcfg(k, step_tgt[k]));
            enter_fault(k);
          end else if (st[k] == S_IDLE && !recov[k] && ack_valid[k] && (choose(
                  k, eff(k)
              ) == K_VDOWN || choose(
                  k, eff(k)
              ) == K_VUP) && vcode(
                  k, eff(k)
              ) == rail[k] && now - t_state[k] > 2) begin
            // A voltage step to the code last acknowledged at the pins: taken at once, with no
            // regulator handshake (specification: DVFS controller, steps)
            volt[k]      = eff(k);
            t_skip[k]    = now;
            skip_code[k] = rail[k];
            log[k].push_back($sformatf("V%0d", eff(k)));
            step_end(k);
          end else if (!at_target(
                  k
              ) && now - t_state[k] > IDLE_LIMIT && now - t_tgt[k] > IDLE_LIMIT + settle(
                  k
              )) begin
            err(k, "no step started towards the effective target");
            t_state[k] = now;
          end
        end
        S_VREG: begin
          if (vfall && vack_q[k] !== 1'b1) err(k, "vreg_req_o fell before the acknowledge");
          if (vack[k] !== 1'b1 && vreq[k] === 1'b1 && timeout(
                  k
              ) != 0 && now - t_state[k] > timeout(
                  k
              ) + 4) begin
            n_fault[k]++;
            set_evt(k, E_DVFS_EVT_FAULT);
            st[k]        = S_FAULT;
            t_state[k]   = now;
            // The rail is not known to be at any code after a timeout: the next step to the
            // old code needs a handshake (the rail check keeps the lower of the two codes)
            ack_valid[k] = 1'b0;
          end else if (afall && vreq[k] !== 1'b1) begin
            volt[k]   = step_tgt[k];
            t_vend[k] = now;
            step_end(k);
            if (recov[k]) begin
              // The re-apply continues with a frequency step to the same point
              st[k]      = S_IDLE;
              t_state[k] = now;
            end
          end
        end
        S_FREQ: begin
          if (vrise) err(k, "regulator step started during a frequency step");
          if (drise) div_sent[k] = 1'b1;
          if (dack_rise) begin
            div_done[k] = 1'b1;
            div_sent[k] = 1'b0;
          end
          if (drise && !relock_first[k] && div_done[k])
            err(k, "second divider command in one step");
          if (relock_need[k] && pll.dvfs_done[p] && pll.dvfs_ok[p]) relock_done[k] = 1'b1;
          if (relock_need[k] && pll.st[p] == arp_pll_ref::P_ERROR &&
              (relock_first[k] || div_done[k])) begin
            // A relock ending in ERROR enters FAULT (a divider step done first stays applied)
            if (div_done[k]) begin
              owned[k]  = 1'b1;
              cur_m1[k] = step_m1[k];
            end
            div_sent[k] = 1'b0;
            n_fault[k]++;
            set_evt(k, E_DVFS_EVT_FAULT);
            st[k]      = S_FAULT;
            t_state[k] = now;
          end else if (div_done[k] && (!relock_need[k] || relock_done[k])) begin
            // The step ends at the acknowledge that completes it; the divider hook's release
            // may overlap the next step
            freq[k]   = step_tgt[k];
            owned[k]  = 1'b1;
            cur_m1[k] = step_m1[k];
            recov[k]  = 1'b0;
            step_end(k);
          end
        end
        S_FAULT: begin
          if (vfall) err(k, "vreg_req_o fell in FAULT before the fault clear");
          if (vrise || drise) err(k, "a step started in FAULT");
        end
        S_RECOVER: begin
          if (vreq[k] !== 1'b1 && vack[k] !== 1'b1) begin
            st[k]      = S_IDLE;
            t_state[k] = now;
            t_vend[k]  = -1000;
          end
        end
        default: ;
      endcase
      vreq_q[k] = vreq[k];
      vack_q[k] = vack[k];
      dreq_q[k] = arp_pdt_probe_pkg::div_req[k];
      dack_q[k] = arp_pdt_probe_pkg::div_ack[k];
      fb_q[k]   = arp_pdt_probe_pkg::fb_req[p];
    end
  endfunction

  // Ratio minus one of the domain's clocks now, once a divider command has owned them: the ratio
  // in use outside frequency steps; in a frequency step the old ratio before its divider command
  // and the new one after its acknowledge (so during a relock, on the reference clock, whichever
  // was applied); not defined between the command and its acknowledge. Returns 0 when not
  // defined or not owned.
  function bit ratio_now(int unsigned k, output int m1);
    m1 = cur_m1[k];
    if (!owned[k] && !(st[k] == S_FREQ && div_done[k])) return 1'b0;
    if (st[k] != S_FREQ) return 1'b1;
    if (div_sent[k]) return 1'b0;
    if (div_done[k]) m1 = step_m1[k];
    return 1'b1;
  endfunction

  // ---- Predicted registers ------------------------------------------------------------------
  // Settled at the target or in FAULT. The model ends a voltage step at the regulator
  // acknowledge's fall, the controller at the last of the settle cycles that follow it (its
  // DVFS_STATUS shows the step's point and busy low only from then): so not settled before the
  // settle time after the last acknowledge fall is over, whatever the settle time is.
  function bit settled(int unsigned k);
    return (at_target(k) || st[k] == S_FAULT) && now - t_state[k] > 40 && now - t_tgt[k] > 40 &&
        (st[k] == S_FAULT || t_vend[k] < 0 || now - t_vend[k] > settle(k) + 4);
  endfunction

  // DVFS_STATUS of a settled domain
  function void status(int unsigned k, output logic [31:0] v, output logic [31:0] m);
    v        = '0;
    m        = 32'h007F_FFFF;
    v[3:0]   = 4'(freq[k]);
    v[7:4]   = 4'(volt[k]);
    v[11:8]  = 4'(eff(k));
    v[15:12] = 4'(req[k]);
    v[16]    = 1'b0;
    v[17]    = st[k] == S_FAULT;
    v[18]    = eff(k) < req[k];
    v[19]    = emerg;
    v[22:20] = (st[k] == S_FAULT) ? 3'd5 : 3'd0;
    if (st[k] == S_FAULT) m[16] = 1'b0;
    // Capped in an emergency: the specification defines it against the cap only
    if (emerg) m[18] = 1'b0;
  endfunction

  function string log_str(int unsigned k);
    string s;
    s = "";
    foreach (log[k][i]) s = {s, (i > 0) ? " " : "", log[k][i]};
    return s;
  endfunction
endclass
