// Reference model, completion lag: the number of cycles after a domain's record closes at the
// pins within which the design completes the transition. It is LAG_BASE (acknowledge
// synchronizers and handshakes) plus, when a delay follows the close (a transition ending below
// ON), the delay of the step table's last step: N (P + 1) cycles at most for N ticks at a
// prescale P. A step delay or prescale written while the transition ran counts with the larger of
// its old and new values (the write may not have arrived when the step sampled it).
class arp_ref_step_timing;

  // The specification gives no single figure for the synchronizer and handshake part: after an
  // ON record closes (devices exited at the pins) the device channel may still wait for a bridge
  // exit, whose length is the bridge model's; 16 covers the synchronizers, the acknowledges, the
  // policy unit's completion and the tests' bridge latencies.
  localparam int LAG_BASE = 16;

  arp_ref_model       m;

  // Cycles after the last record of domain d closed within which the design completes it.
  longint             lag_c    [NUM_PD];
  // Step delays and prescale a step may have sampled: the values before the last write, kept
  // while that write may not have arrived (command numbers, -1 none)
  logic         [7:0] dly_prev [NUM_PD] [16];
  int                 dly_cmd  [NUM_PD];
  logic         [7:0] pre_prev;
  int                 pre_cmd;

  function new(arp_ref_model m);
    this.m = m;
  endfunction

  function void reset();
    for (int d = 0; d < NUM_PD; d++) begin
      lag_c[d]   = LAG_BASE;
      dly_cmd[d] = -1;
      for (int k = 0; k < 16; k++) dly_prev[d][k] = '0;
    end
    pre_prev = '0;
    pre_cmd  = -1;
  endfunction

  function longint lag(int unsigned d);
    return lag_c[d];
  endfunction

  // A delay or prescale write (command n) replaced old_v.
  function void dly_written(arp_reg_model::kind_e k, int unsigned d, logic [15:0] addr,
                            logic [31:0] old_v, int n);
    if (k == arp_reg_model::K_DLY_PRESCALE) begin
      if (pre_cmd >= 0 && m.cmds.cmd_hi[pre_cmd] >= m.now && old_v[7:0] < pre_prev) begin
        old_v[7:0] = pre_prev;
      end
      pre_prev = old_v[7:0];
      pre_cmd  = n;
      return;
    end
    for (int w = 0; w < 4; w++) begin
      if (addr != m.regs.pd_addr(d, PD_DLY0 + 4 * w)) continue;
      for (int b = 0; b < 4; b++) begin
        logic [7:0] o;
        o = old_v[8*b+:8];
        if (dly_cmd[d] >= 0 && m.cmds.cmd_hi[dly_cmd[d]] >= m.now && dly_prev[d][4*w+b] > o)
          o = dly_prev[d][4*w+b];
        dly_prev[d][4*w+b] = o;
      end
    end
    dly_cmd[d] = n;
  endfunction

  // Delay of step idx of domain d in cycles, at most: ticks N at a prescale P last up to
  // N (P + 1) cycles; a value written while the transition (opened at t0) ran may be either.
  function longint step_delay(int unsigned d, int idx, longint t0);
    logic   [31:0] v;
    longint        n;
    longint        p;
    v = m.regs.get_rw(m.regs.pd_addr(d, PD_DLY0 + 4 * (idx / 4)));
    n = v[8*(idx%4)+:8];
    if (dly_cmd[d] >= 0 && m.cmds.cmd_hi[dly_cmd[d]] >= t0 && dly_prev[d][idx] > n) begin
      n = dly_prev[d][idx];
    end
    v = m.regs.get_rw(REG_DLY_PRESCALE);
    p = v[7:0];
    if (pre_cmd >= 0 && m.cmds.cmd_hi[pre_cmd] >= t0 && pre_prev > p) p = pre_prev;
    return n * (p + 1);
  endfunction

  // Last switch step of a record's transition when a delay follows the record's close (a
  // transition ending below ON: the step table's last step), else -1 (a transition to ON closes
  // after every delay, at the device exit; a deny switches nothing).
  static function int last_step(arp_dom_record r);
    if (r.tuples.size() == 0 || r.to_mode == 3) return -1;
    case (r.to_mode)
      0: return (r.from_mode == 1) ? int'(arp_pkg::STEP_RAM_OFF) : int'(arp_pkg::STEP_LGC_OFF);
      1: return int'(arp_pkg::STEP_LGC_OFF);
      default: return int'(arp_pkg::STEP_LGC_ONRET_RET);
    endcase
  endfunction

  function longint lag_calc(arp_dom_record r);
    int k;
    k = last_step(r);
    return LAG_BASE + ((k < 0) ? 0 : step_delay(r.d, k, r.t_open));
  endfunction

  // Record r of its domain closed: the completion lag of that transition.
  function void closed(arp_dom_record r);
    lag_c[r.d] = lag_calc(r);
  endfunction
endclass
