// Reference model, fault clear outcomes (register section: PD_FCLR_DONE and PD_FCLR_FAIL, bit per
// domain, interrupt sources FCLR_DONE and FCLR_FAIL, W1C, an event in the clear's cycle wins;
// PD_FAULT_CLR and PD_STATUS busy; sequences section, FAULT):
// - FCLR_DONE: a fault clear reached OFF. The policy unit reports it in the cycle the domain
//   leaves FAULT at OFF, once the sequencer has seen every segment acknowledge low: from a few
//   cycles before the fault clear's record closes at the pins (the monitor's sampling) to the
//   completion lag after it.
// - FCLR_FAIL: a fault clear was abandoned because the domain's clocks did not report stopped,
//   or a segment acknowledge did not fall, within the acknowledge timeout (ACK_TIMEOUT). The
//   clear's wait for the clocks starts once the devices are quiesced (after the clear's device
//   entry, or at the clear's arrival when no entry is owed) and the sequencer has the clear: from
//   the first cycle after the clear's earliest arrival with every device slot quiesced at the
//   pins (t_q), within START_MAX cycles. The abandon pulse reaches the register block two cycles
//   after the timeout cycle. So the clear is abandoned certainly when the clocks are not all
//   stopped at the pins (QREQn and QACCEPTn low) by t_q + timeout + START_MAX, and is not
//   abandoned at the clocks when they are stopped before t_q + timeout - SYNC (the stop is seen
//   through the acknowledge synchronizer). The switch-off and its wait for every segment
//   acknowledge low start once the sequencer sees the clocks stopped: from the first cycle from
//   t_q on with the clocks stopped at the pins (t_s), within START_MAX cycles. So the clear is
//   abandoned certainly when one segment acknowledge stays high at the pins from t_s through
//   t_s + timeout + START_MAX, and is not abandoned there when every acknowledge is low at the
//   pins before t_s + timeout - SYNC. Between the bounds the bit is not predicted. A clear whose
//   device entry is denied never quiesces the devices and is not abandoned.
// - Fault report: a certain abandon makes it step STEP_LGC_OFF with code FLT_CLK (the clocks), or
//   the switch-off step and code of the chain whose acknowledge was held (STEP_LGC_OFF with
//   FLT_SW_LGC, STEP_RAM_OFF with FLT_SW_RAM; not known when both were held). It is not compared
//   for a read that may execute while the abandon is possible (the devices quiesced, or inside
//   the abandon's window), nor after an abandon that was possible only, until the domain leaves
//   FAULT.
// - PD_STATUS busy: high from the clear until it ends (FAULT left at OFF, refused, abandoned at
//   the clock stop, or FAULT re-entered at the switch-off). A read behind the clear executes
//   after it (the register section's ordering rule); its busy bit is predicted high while the
//   pins show that no end can have happened by its completion: no device deny since the clear
//   (refused) and, once the devices are quiesced, the clocks not stopped (no switch-off, so no
//   completion) before t_q + timeout, or the clocks stopped and one segment acknowledge held
//   high since (no completion) before t_s + timeout (no abandon). After an abandon predicted
//   certain, and with no later clear of the domain, busy is predicted low for a read that
//   executes after the abandon's window. A second clear written while one is watched stops the
//   busy prediction for it.
class arp_ref_fclr;

  localparam longint INF = 64'h3FFF_FFFF_FFFF_FFFF;
  localparam int DONE_EARLY = 2;
  localparam int START_MAX = 12;
  localparam int SYNC = 4;
  localparam int PULSE = 3;
  // Fault report (arp_step_e, arp_fault_e of the sequencer's waits)
  localparam int S_LGC_OFF = int'(arp_pkg::STEP_LGC_OFF);
  localparam int S_RAM_OFF = int'(arp_pkg::STEP_RAM_OFF);
  localparam int F_SW_LGC = int'(arp_pkg::FLT_SW_LGC);
  localparam int F_SW_RAM = int'(arp_pkg::FLT_SW_RAM);
  localparam int F_CLK = int'(arp_pkg::FLT_CLK);

  arp_ref_model m;
  arp_ref_evt_bits done_bits;  // PD_FCLR_DONE
  arp_ref_evt_bits fail_bits;  // PD_FCLR_FAIL
  arp_ref_evt_bits irq_bits;  // IRQ_RAW bits FCLR_DONE (0) and FCLR_FAIL (1)
  // A clear of the domain in FAULT is being watched for its abandon: command, quiesced cycle,
  // clocks stopped cycle (-1 not yet), the clock stop near its deadline (the clock abandon
  // possible), the segment acknowledges ({RAM, logic}) high at the pins at every cycle from t_s
  int clr_cmd[NUM_PD];
  longint t_q[NUM_PD];
  longint t_s[NUM_PD];
  bit clk_late[NUM_PD];
  logic [31:0] ack_held[NUM_PD];
  // The last fault clear of each domain written in FAULT (command number), -1 none
  int clr_n[NUM_PD];
  // Busy of the watched clear predictable (no device deny, no second clear since it)
  bit busy_ok[NUM_PD];
  // The clear (command) whose abandon was predicted certain, and its window's end
  int end_n[NUM_PD];
  longint end_hi[NUM_PD];
  // The fault report may differ from the states' until this cycle (INF: not known), -1 none
  longint rep_hi[NUM_PD];
  int unsigned n_fail_pred;  // abandons predicted certain
  int unsigned n_done_pred;  // completions predicted
  int unsigned n_busy_hi;  // PD_STATUS reads inside a clear with busy predicted high
  int unsigned n_busy_lo;  // PD_STATUS reads after a certain abandon with busy predicted low

  function new(arp_ref_model m);
    this.m    = m;
    done_bits = new(m, NUM_PD);
    fail_bits = new(m, NUM_PD);
    irq_bits  = new(m, 2);
  endfunction

  function void reset();
    done_bits.reset();
    fail_bits.reset();
    irq_bits.reset();
    for (int d = 0; d < NUM_PD; d++) begin
      clr_cmd[d]  = -1;
      t_q[d]      = -1;
      t_s[d]      = -1;
      clk_late[d] = 1'b0;
      ack_held[d] = '0;
      clr_n[d]    = -1;
      busy_ok[d]  = 1'b0;
      end_n[d]    = -1;
      end_hi[d]   = -1;
      rep_hi[d]   = -1;
    end
  endfunction

  // ---- Registers ----------------------------------------------------------------------------
  // A PD_FAULT_CLR write with bit 0 set (command n) of domain d.
  function void clear_written(int unsigned d, int n);
    bit all_fault;
    all_fault = 1'b1;
    foreach (m.doms.hyp[d][j]) if (!m.doms.hyp[d][j].fault) all_fault = 1'b0;
    if (!all_fault) return;
    busy_ok[d]  = (clr_cmd[d] < 0);
    clr_cmd[d]  = n;
    t_q[d]      = -1;
    t_s[d]      = -1;
    clk_late[d] = 1'b0;
    ack_held[d] = '0;
    clr_n[d]    = n;
  endfunction

  // A read of d's PD_STATUS predicted now is right behind d's fault clear: the clear was the
  // last command and completed on APB in this cycle (the read's own command is not yet
  // numbered when its value is predicted)
  function bit behind_clear(int unsigned d);
    int n;
    n = clr_n[d];
    return n >= 0 && n == m.cmds.cmd_issue.size() - 1 && m.cmds.cmd_done[n] == m.now;
  endfunction

  function void done_cleared(logic [31:0] bits, int n);
    for (int d = 0; d < NUM_PD; d++) if (bits[d]) done_bits.cleared(d, n);
  endfunction

  function void fail_cleared(logic [31:0] bits, int n);
    for (int d = 0; d < NUM_PD; d++) if (bits[d]) fail_bits.cleared(d, n);
  endfunction

  function void irq_cleared(logic [31:0] bits, int n);
    if (bits[IRQ_FCLR_DONE]) irq_bits.cleared(0, n);
    if (bits[IRQ_FCLR_FAIL]) irq_bits.cleared(1, n);
  endfunction

  // ---- Events -------------------------------------------------------------------------------
  // The fault clear record of d closed at OFF.
  function void clear_done(int unsigned d);
    longint hi;
    hi = m.now + m.timing.lag(d);
    void'(done_bits.add(d, m.now - DONE_EARLY, hi, 1'b1));
    void'(irq_bits.add(0, m.now - DONE_EARLY, hi, 1'b1));
    n_done_pred++;
    clr_cmd[d] = -1;
    busy_ok[d] = 1'b0;
    rep_hi[d]  = -1;
  endfunction

  // An abandon of d's watched clear in lo .. hi (certain or possible) with fault report step and
  // code (step -1: not known); the watch ends.
  function void fail_event(int unsigned d, longint lo, longint hi, bit sure, int step, int code);
    fail_window(d, lo, hi, sure);
    if (sure) begin
      n_fail_pred++;
      end_n[d]  = clr_cmd[d];
      end_hi[d] = hi;
    end
    if (sure && step >= 0 && rep_hi[d] != INF) begin
      m.doms.fault_report(d, step, code);
      rep_hi[d] = hi;
    end else begin
      rep_hi[d] = INF;
    end
    clr_cmd[d] = -1;
    busy_ok[d] = 1'b0;
  endfunction

  // The PD_FCLR_FAIL bit of d and IRQ_RAW bit FCLR_FAIL set in lo .. hi (certain or possible)
  function void fail_window(int unsigned d, longint lo, longint hi, bit sure);
    void'(fail_bits.add(d, lo, hi, sure));
    void'(irq_bits.add(1, lo, hi, sure));
  endfunction

  // The fault report of d may be changed by a clear's abandon for a read executing from lo on
  function bit report_open(int unsigned d, longint lo);
    return (clr_cmd[d] >= 0 && t_q[d] >= 0) || (rep_hi[d] >= 0 && lo <= rep_hi[d]);
  endfunction

  // The segment acknowledges of d at the pins, {RAM, logic}
  function logic [31:0] seg_acks(int unsigned d);
    return 32'({m.mon.c_ram_ack[d], m.mon.c_lgc_ack[d]});
  endfunction

  // A device or bridge slot of d denied at the pins in this cycle
  function bit deny_seen(int unsigned d);
    for (int s = 0; s < NUM_SLOT; s++) if (m.mon.slot_deny_ev(d, s)) return 1'b1;
    foreach (m.mon.dom_brgs[d][i]) begin
      if (m.mon.c_bqdeny[m.mon.dom_brgs[d][i]] && !m.mon.p_bqdeny[m.mon.dom_brgs[d][i]]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Every aon_clk cycle, after the monitor sampled the pins.
  function void tick();
    longint tmo;
    tmo = m.regs.get_rw(REG_ACK_TIMEOUT) & 32'h0000_FFFF;
    for (int d = 0; d < NUM_PD; d++) begin
      if (clr_cmd[d] < 0) continue;
      if (m.now >= m.cmds.cmd_lo(clr_cmd[d]) && deny_seen(d)) busy_ok[d] = 1'b0;
      if (t_q[d] < 0) begin
        if (m.now >= m.cmds.cmd_lo(clr_cmd[d]) && m.mon.dev_quiesced(d)) t_q[d] = m.now;
        else continue;
      end
      // No timeout: the clear is never abandoned
      if (tmo == 0) continue;
      if (t_s[d] < 0) begin
        if (m.mon.clk_stopped(d)) begin
          // Stopped in time: the clear goes on to the switch-off; near the deadline the abandon
          // at the clocks is possible
          t_s[d]      = m.now;
          ack_held[d] = seg_acks(d);
          if (m.now >= t_q[d] + tmo - SYNC) begin
            clk_late[d] = 1'b1;
            rep_hi[d]   = INF;
            fail_window(d, t_q[d] + tmo, t_q[d] + tmo + START_MAX + PULSE, 1'b0);
          end
        end else if (m.now > t_q[d] + tmo + START_MAX) begin
          fail_event(d, t_q[d] + tmo, t_q[d] + tmo + START_MAX + PULSE, 1'b1, S_LGC_OFF, F_CLK);
          continue;
        end else begin
          continue;
        end
      end
      // The switch-off's wait for every segment acknowledge low
      ack_held[d] &= seg_acks(d);
      if (seg_acks(d) == '0) begin
        // Every acknowledge low: in time the clear completes, near the deadline it may not
        if (m.now >= t_s[d] + tmo - SYNC) begin
          fail_event(d, t_s[d] + tmo, t_s[d] + tmo + START_MAX + PULSE, 1'b0, -1, 0);
        end
        clr_cmd[d] = -1;
      end else if (m.now > t_s[d] + tmo + START_MAX) begin
        // One acknowledge held high through the wait: certain, unless the clear may have been
        // abandoned at the clocks already; acknowledges that fell in turn: not predicted
        bit lgc;
        bit ram;
        lgc = (ack_held[d] & ((32'h1 << NUM_LGC_SEG) - 1)) != '0;
        ram = (ack_held[d] >> NUM_LGC_SEG) != '0;
        fail_event(d, t_s[d] + tmo, t_s[d] + tmo + START_MAX + PULSE, (lgc || ram) && !clk_late[d],
                   (lgc == ram) ? -1 : (lgc ? S_LGC_OFF : S_RAM_OFF), lgc ? F_SW_LGC : F_SW_RAM);
      end
    end
  endfunction

  // ---- Reads --------------------------------------------------------------------------------
  // PD_STATUS busy of domain d for a read (command n) sampled between x_lo and x_hi, called once
  // it has completed (the pins are known up to x_hi): v and whether it is predicted.
  function void busy_read(int unsigned d, int n, longint x_lo, longint x_hi, output bit v,
                          output bit known);
    longint tmo;
    longint bound;
    tmo   = m.regs.get_rw(REG_ACK_TIMEOUT) & 32'h0000_FFFF;
    v     = 1'b0;
    known = 1'b0;
    foreach (m.doms.hyp[d][j]) if (!m.doms.hyp[d][j].fault) return;
    if (clr_cmd[d] >= 0 && busy_ok[d] && n > clr_cmd[d] && clr_n[d] == clr_cmd[d] && tmo != 0) begin
      if (t_q[d] < 0) bound = INF;
      else if (t_s[d] < 0 || clk_late[d]) bound = t_q[d] + tmo;
      else if (ack_held[d] != '0) bound = t_s[d] + tmo;
      else bound = -1;
      if (x_hi < bound) begin
        v     = 1'b1;
        known = 1'b1;
        n_busy_hi++;
      end
      return;
    end
    if (clr_cmd[d] < 0 && end_n[d] >= 0 && end_n[d] == clr_n[d] && n > end_n[d] &&
        x_lo > end_hi[d] + 1) begin
      known = 1'b1;
      n_busy_lo++;
    end
  endfunction

  function void dom_read(bit fail, longint x_lo, longint x_hi, output logic [31:0] v,
                         output logic [31:0] mask);
    v    = '0;
    mask = '1;
    for (int d = 0; d < NUM_PD; d++) begin
      bit b;
      bit k;
      if (fail) fail_bits.expect_bit(d, x_lo, x_hi, b, k);
      else done_bits.expect_bit(d, x_lo, x_hi, b, k);
      v[d]    = b;
      mask[d] = k;
    end
  endfunction

  // IRQ_RAW bits FCLR_DONE and FCLR_FAIL.
  function void irq_read(longint x_lo, longint x_hi, output logic [31:0] v,
                         output logic [31:0] mask);
    bit b;
    bit k;
    v    = '0;
    mask = '0;
    irq_bits.expect_bit(0, x_lo, x_hi, b, k);
    v[IRQ_FCLR_DONE]    = b;
    mask[IRQ_FCLR_DONE] = k;
    irq_bits.expect_bit(1, x_lo, x_hi, b, k);
    v[IRQ_FCLR_FAIL]    = b;
    mask[IRQ_FCLR_FAIL] = k;
  endfunction
endclass
