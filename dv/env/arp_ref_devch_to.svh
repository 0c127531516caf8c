// Reference model, device channel handshake timeout (device channel section: a slot whose
// handshake started in design cycle s and has not completed by s + DEVCH_TIMEOUT - 1 pulses in
// s + DEVCH_TIMEOUT, at most once per handshake; the register section: PD_DEVCH_TO bit d,
// PD_TO_SLOT of d bit s for device slot s and 8 + b for bridge slot b, IRQ_RAW bit 12, each W1C).
//
// External slots are followed at the pins: a Q-Channel handshake starts when QREQn changes and
// is answered when QACCEPTn follows it (or QDENY rises on an entry, or falls after a deny's
// completion); a P-Channel handshake starts with its PSTATE change (or PREQ rise) and ends when
// PREQ, PACCEPT and PDENY are all low after PREQ rose. From the device channel's latency table
// (the engine's request flop before the pins, a synchronizer after them: a Q-Channel handshake
// answered at once lasts 3 cycles, a P-Channel one 7) and the monitor's half-cycle offset, a
// handshake that took p cycles at the pins lasted p + D_ADD_MIN to p + D_ADD_MAX cycles in the
// design: it timed out certainly when p + D_ADD_MIN >= timeout, possibly when
// p + D_ADD_MAX >= timeout, and the bit is set within EV_SLACK cycles of its start plus the
// timeout. A bridge slot's handshake is internal (the combiner's port); it waits at most for two
// handshakes of the bridge at its pins (an exit in progress, then the entry) plus the
// combiner's latency, so a bridge slot cannot time out while every handshake of the bridge at
// the pins lasts less than (timeout - BRG_MARGIN) / 2 cycles; otherwise its bits are not
// predicted until a clear that certainly came after that handshake.
class arp_ref_devch_to;

  localparam longint INF = 64'h3FFF_FFFF_FFFF_FFFF;
  localparam int D_ADD_MIN = 2;
  localparam int D_ADD_MAX = 6;
  localparam int EV_SLACK = 4;
  localparam int BRG_MARGIN = 16;
  localparam int NSB = NUM_SLOT + NUM_BRIDGE;  // slot bits of one domain (bridges from NUM_SLOT)

  arp_ref_model m;
  // Bits: PD_DEVCH_TO per domain, PD_TO_SLOT per domain and slot (index d * NSB + k), IRQ bit 12
  arp_ref_evt_bits dom_bits;
  arp_ref_evt_bits slot_bits;
  arp_ref_evt_bits irq_bit;
  // DEVCH_TIMEOUT before the pending write and after it, command of the pending write (-1 none)
  int unsigned to_old;
  int unsigned to_new;
  int to_cmd;
  // External slot handshakes at the pins
  bit busy[NUM_PD][NUM_SLOT];
  bit dir[NUM_PD][NUM_SLOT];  // Q-Channel: the QREQn level requested
  longint t_start[NUM_PD][NUM_SLOT];
  bit fired[NUM_PD][NUM_SLOT];  // a certain timeout of this handshake was recorded
  longint p_chg_t[NUM_PD][NUM_SLOT];  // last PSTATE change
  // Bridge handshakes at the pins
  bit b_busy[NUM_BRIDGE];
  bit b_dir[NUM_BRIDGE];
  longint b_start[NUM_BRIDGE];
  bit b_open[NUM_BRIDGE];  // an unbounded possible timeout of its slots is recorded

  function new(arp_ref_model m);
    this.m    = m;
    dom_bits  = new(m, NUM_PD);
    slot_bits = new(m, NUM_PD * NSB);
    irq_bit   = new(m, 1);
  endfunction

  function void reset();
    dom_bits.reset();
    slot_bits.reset();
    irq_bit.reset();
    to_old = 0;
    to_new = 0;
    to_cmd = -1;
    for (int d = 0; d < NUM_PD; d++) begin
      for (int s = 0; s < NUM_SLOT; s++) begin
        busy[d][s]    = 1'b0;
        dir[d][s]     = 1'b0;
        t_start[d][s] = -1;
        fired[d][s]   = 1'b0;
        p_chg_t[d][s] = -1;
      end
    end
    for (int b = 0; b < NUM_BRIDGE; b++) begin
      b_busy[b]  = 1'b0;
      b_dir[b]   = 1'b0;
      b_start[b] = -1;
      b_open[b]  = 1'b0;
    end
  endfunction

  // ---- Registers ----------------------------------------------------------------------------
  function void timeout_written(logic [31:0] old_v, logic [31:0] new_v, int n);
    to_old = (to_cmd >= 0) ? to_new : old_v[15:0];
    to_new = new_v[15:0];
    to_cmd = n;
  endfunction

  // Smallest and largest timeout that may be in force now (0: off).
  function void timeouts(output int unsigned t_min, output int unsigned t_max);
    t_min = to_old;
    t_max = to_old;
    if (to_cmd >= 0 && m.now >= m.cmds.cmd_lo(to_cmd)) begin
      if (m.cmds.cmd_hi[to_cmd] != INF && m.now > m.cmds.cmd_hi[to_cmd]) begin
        to_old = to_new;
        to_cmd = -1;
        t_min  = to_new;
        t_max  = to_new;
      end else begin
        if (to_new < t_min) t_min = to_new;
        if (to_new > t_max) t_max = to_new;
      end
    end
  endfunction

  // W1C writes (command n): PD_DEVCH_TO bits, PD_TO_SLOT bits of domain d, IRQ_RAW bit 12.
  function void dom_cleared(logic [31:0] bits, int n);
    for (int d = 0; d < NUM_PD; d++) if (bits[d]) dom_bits.cleared(d, n);
  endfunction

  function void slot_cleared(int unsigned d, logic [31:0] bits, int n);
    for (int s = 0; s < NUM_SLOT; s++) if (bits[s]) slot_bits.cleared(d * NSB + s, n);
    for (int b = 0; b < NUM_BRIDGE; b++)
    if (bits[8+b]) slot_bits.cleared(d * NSB + NUM_SLOT + b, n);
  endfunction

  function void irq_cleared(int n);
    irq_bit.cleared(0, n);
  endfunction

  // ---- Events -------------------------------------------------------------------------------
  function void event_of(int unsigned d, int unsigned k, longint lo, longint hi, bit sure);
    void'(slot_bits.add(d * NSB + k, lo, hi, sure));
    void'(dom_bits.add(d, lo, hi, sure));
    void'(irq_bit.add(0, lo, hi, sure));
  endfunction

  // A handshake of slot s of d that started at the pins in t0 lasted p cycles at the pins
  // (pending: p so far): its timeout, certain or possible, is recorded.
  function void judge(int unsigned d, int unsigned s, int p, bit pending, int unsigned t_min,
                      int unsigned t_max);
    bit sure;
    bit maybe;
    if (fired[d][s]) return;
    // A timeout of 0 is off; with both values possible only a timeout under each is certain
    sure  = (t_min != 0) && (p + D_ADD_MIN >= int'(t_max));
    maybe = (t_max != 0) && (p + D_ADD_MAX >= int'((t_min != 0) ? t_min : t_max));
    if (pending && !sure) return;
    if (!maybe) return;
    event_of(d, s, t_start[d][s] + ((t_min != 0) ? t_min : t_max) - EV_SLACK,
             t_start[d][s] + t_max + EV_SLACK, sure);
    if (sure) fired[d][s] = 1'b1;
  endfunction

  function void start_hs(int unsigned d, int unsigned s, longint t0, int unsigned t_min,
                         int unsigned t_max);
    if (busy[d][s]) judge(d, s, int'(m.now - t_start[d][s]), 1'b0, t_min, t_max);
    busy[d][s]    = 1'b1;
    t_start[d][s] = t0;
    fired[d][s]   = 1'b0;
  endfunction

  function void end_hs(int unsigned d, int unsigned s, int unsigned t_min, int unsigned t_max);
    judge(d, s, int'(m.now - t_start[d][s]), 1'b0, t_min, t_max);
    busy[d][s] = 1'b0;
  endfunction

  // Every aon_clk cycle, after the monitor sampled the pins.
  function void tick();
    int unsigned    t_min;
    int unsigned    t_max;
    arp_pin_monitor mo;
    mo = m.mon;
    timeouts(t_min, t_max);
    for (int d = 0; d < NUM_PD; d++) begin
      for (int s = 0; s < NUM_SLOT; s++) begin
        case (mo.slot_type(
            d, s
        ))
          2'd2: begin
            if (mo.c_qreqn[d][s] !== mo.p_qreqn[d][s]) begin
              start_hs(d, s, m.now, t_min, t_max);
              dir[d][s] = mo.c_qreqn[d][s];
            end else if (busy[d][s]) begin
              if (dir[d][s] ? (mo.c_qacc[d][s] === 1'b1 && mo.c_qdeny[d][s] === 1'b0) :
                  (mo.c_qacc[d][s] === 1'b0 || mo.c_qdeny[d][s] === 1'b1)) begin
                end_hs(d, s, t_min, t_max);
              end
            end
          end
          2'd1: begin
            if (mo.c_pstate[d][s] !== mo.p_pstate[d][s] && mo.c_preq[d][s] !== 1'b1) begin
              p_chg_t[d][s] = m.now;
            end
            if (mo.c_preq[d][s] === 1'b1 && mo.p_preq[d][s] !== 1'b1) begin
              start_hs(d, s,
                       (p_chg_t[d][s] >= 0 && p_chg_t[d][s] + 2 >= m.now) ? p_chg_t[d][s] : m.now,
                       t_min, t_max);
            end else if (busy[d][s] && mo.c_preq[d][s] === 1'b0 &&
                         mo.c_paccept[d][s] === 1'b0 && mo.c_pdeny[d][s] === 1'b0) begin
              end_hs(d, s, t_min, t_max);
            end
          end
          default: busy[d][s] = 1'b0;
        endcase
        if (busy[d][s]) judge(d, s, int'(m.now - t_start[d][s]), 1'b1, t_min, t_max);
      end
    end
    for (int b = 0; b < NUM_BRIDGE; b++) begin
      if (mo.c_bqreqn[b] !== mo.p_bqreqn[b]) begin
        b_busy[b]  = 1'b1;
        b_dir[b]   = mo.c_bqreqn[b];
        b_start[b] = m.now;
      end else if (b_busy[b] && (b_dir[b] ? (mo.c_bqacc[b] === 1'b1 && mo.c_bqdeny[b] === 1'b0) :
                                 (mo.c_bqacc[b] === 1'b0 || mo.c_bqdeny[b] === 1'b1))) begin
        b_busy[b] = 1'b0;
        if (b_open[b]) begin
          b_open[b] = 1'b0;
          for (int d = 0; d < NUM_PD; d++) begin
            if (!bridge_pd(b) [d]) continue;
            slot_bits.bound(d * NSB + NUM_SLOT + b, m.now + t_max + BRG_MARGIN);
            dom_bits.bound(d, m.now + t_max + BRG_MARGIN);
          end
          irq_bit.bound(0, m.now + t_max + BRG_MARGIN);
        end
      end
      // A bridge handshake long enough for a slot behind it to time out: the slots' bits may be
      // set from now on, until a bound after the handshake ends
      if (b_busy[b] && !b_open[b] && t_max != 0 &&
          2 * (m.now - b_start[b]) + BRG_MARGIN >= ((t_min != 0) ? t_min : t_max)) begin
        b_open[b] = 1'b1;
        for (int d = 0; d < NUM_PD; d++) begin
          if (bridge_pd(b) [d]) event_of(d, NUM_SLOT + b, b_start[b] - BRG_MARGIN, INF, 1'b0);
        end
      end
    end
  endfunction

  // ---- Reads --------------------------------------------------------------------------------
  // Expected PD_DEVCH_TO, PD_TO_SLOT of d, or IRQ_RAW bit 12 of a read sampled in x_lo .. x_hi.
  function void dom_read(longint x_lo, longint x_hi, output logic [31:0] v,
                         output logic [31:0] mask);
    v    = '0;
    mask = '1;
    for (int d = 0; d < NUM_PD; d++) begin
      bit b;
      bit k;
      dom_bits.expect_bit(d, x_lo, x_hi, b, k);
      v[d]    = b;
      mask[d] = k;
    end
  endfunction

  function void slot_read(int unsigned d, longint x_lo, longint x_hi, output logic [31:0] v,
                          output logic [31:0] mask);
    v    = '0;
    mask = '1;
    for (int k = 0; k < NSB; k++) begin
      bit b;
      bit kn;
      int bitpos;
      slot_bits.expect_bit(d * NSB + k, x_lo, x_hi, b, kn);
      bitpos       = (k < NUM_SLOT) ? k : 8 + k - NUM_SLOT;
      v[bitpos]    = b;
      mask[bitpos] = kn;
    end
  endfunction

  function void irq_read(longint x_lo, longint x_hi, output bit v, output bit known);
    irq_bit.expect_bit(0, x_lo, x_hi, v, known);
  endfunction
endclass
