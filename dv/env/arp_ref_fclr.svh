// Reference model, fault clear outcomes (register section: PD_FCLR_DONE and PD_FCLR_FAIL, bit per
// domain, interrupt sources FCLR_DONE and FCLR_FAIL, W1C, an event in the clear's cycle wins;
// sequences section, FAULT):
// - FCLR_DONE: a fault clear reached OFF. The policy unit reports it in the cycle the domain
//   leaves FAULT at OFF, once the sequencer has seen every segment acknowledge low: from a few
//   cycles before the fault clear's record closes at the pins (the monitor's sampling) to the
//   completion lag after it.
// - FCLR_FAIL: a fault clear was abandoned because the domain's clocks did not report stopped
//   within the acknowledge timeout (ACK_TIMEOUT). The clear's wait for the clocks starts once the
//   devices are quiesced (after the clear's device entry, or at the clear's arrival when no entry
//   is owed) and the sequencer has the clear: from the first cycle after the clear's earliest
//   arrival with every device slot quiesced at the pins (t_q), within START_MAX cycles. The
//   abandon pulse reaches the register block two cycles after the timeout cycle. So the clear is
//   abandoned certainly when the clocks are not all stopped at the pins (QREQn and QACCEPTn low)
//   by t_q + timeout + START_MAX, and is not abandoned when they are stopped before
//   t_q + timeout - SYNC (the stop is seen through the acknowledge synchronizer); between the two
//   the bit is not predicted. A clear whose device entry is denied never quiesces the devices and
//   is not abandoned.
// - PD_STATUS busy: high from the clear until it ends (FAULT left at OFF, refused or abandoned).
//   A read right behind the clear (the next command, issued as the clear completes on APB)
//   executes five cycles after it (the register section's ordering rule), before any end is
//   possible (each needs a device or clock handshake through the synchronizers, or a sequence
//   step, or the acknowledge timeout): its busy bit is predicted high. Later reads are not
//   predicted (the end's cycle is not known to the model).
class arp_ref_fclr;

  localparam longint INF = 64'h3FFF_FFFF_FFFF_FFFF;
  localparam int DONE_EARLY = 2;
  localparam int START_MAX = 12;
  localparam int SYNC = 4;
  localparam int PULSE = 3;

  arp_ref_model    m;
  arp_ref_evt_bits done_bits;  // PD_FCLR_DONE
  arp_ref_evt_bits fail_bits;  // PD_FCLR_FAIL
  arp_ref_evt_bits irq_bits;  // IRQ_RAW bits FCLR_DONE (0) and FCLR_FAIL (1)
  // A clear of the domain in FAULT is being watched for its abandon: command, quiesced cycle
  int              clr_cmd                                                   [NUM_PD];
  longint          t_q                                                       [NUM_PD];
  // The last fault clear of each domain written in FAULT (command number), -1 none
  int              clr_n                                                     [NUM_PD];
  int unsigned     n_fail_pred;  // abandons predicted certain
  int unsigned     n_done_pred;  // completions predicted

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
      clr_cmd[d] = -1;
      t_q[d]     = -1;
      clr_n[d]   = -1;
    end
  endfunction

  // ---- Registers ----------------------------------------------------------------------------
  // A PD_FAULT_CLR write with bit 0 set (command n) of domain d.
  function void clear_written(int unsigned d, int n);
    bit all_fault;
    all_fault = 1'b1;
    foreach (m.doms.hyp[d][j]) if (!m.doms.hyp[d][j].fault) all_fault = 1'b0;
    if (!all_fault) return;
    clr_cmd[d] = n;
    t_q[d]     = -1;
    clr_n[d]   = n;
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
  endfunction

  function void fail_event(int unsigned d, longint lo, longint hi, bit sure);
    void'(fail_bits.add(d, lo, hi, sure));
    void'(irq_bits.add(1, lo, hi, sure));
    if (sure) n_fail_pred++;
  endfunction

  // Every aon_clk cycle, after the monitor sampled the pins.
  function void tick();
    longint tmo;
    tmo = m.regs.get_rw(REG_ACK_TIMEOUT) & 32'h0000_FFFF;
    for (int d = 0; d < NUM_PD; d++) begin
      if (clr_cmd[d] < 0) continue;
      if (t_q[d] < 0) begin
        if (m.now >= m.cmds.cmd_lo(clr_cmd[d]) && m.mon.dev_quiesced(d)) t_q[d] = m.now;
        continue;
      end
      if (m.mon.clk_stopped(d)) begin
        // Stopped in time: the clear goes on; near the deadline the abandon is possible
        if (m.now >= t_q[d] + tmo - SYNC) begin
          fail_event(d, t_q[d] + tmo, t_q[d] + tmo + START_MAX + PULSE, 1'b0);
        end
        clr_cmd[d] = -1;
      end else if (m.now > t_q[d] + tmo + START_MAX) begin
        fail_event(d, t_q[d] + tmo, t_q[d] + tmo + START_MAX + PULSE, 1'b1);
        clr_cmd[d] = -1;
      end
    end
  endfunction

  // ---- Reads --------------------------------------------------------------------------------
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
