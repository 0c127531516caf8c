// Wake event prediction of the reference model, from the register section: PD_WAKE bit d is set
// by a rising edge of the domain's masked wake level, OR(synchronized wake_i AND
// PD_WAKE_MASK[d]), and IRQ_RAW bit 5 by any domain's; a write of one clears a bit, an event in
// the same cycle as the clear leaves it set.
//
// Timing, from the register block's microarchitecture: the masked level is a flop 3 to 4 aon_clk
// edges after the pin, the policy unit's wake pulse one edge later and the event bit one edge
// after that, so a pin first seen at the monitor in cycle t sets the bit between WK_SET_MIN and
// WK_SET_MAX cycles later. A mask write takes effect in its command's arrival window; a level
// that may change inside that window gives an edge that may or may not have happened. A clear
// takes effect in its command's arrival window; a read samples in its own (from its earliest
// arrival to its completion on APB). A bit is predicted only when every window agrees; otherwise
// it is not compared.
class arp_wake_model;

  localparam longint INF = 64'h3FFF_FFFF_FFFF_FFFF;
  localparam longint NEG = -64'sd1000000;
  localparam int WK_SET_MIN = 3;
  localparam int WK_SET_MAX = 7;
  localparam int MAX_EDGES = 64;

  arp_ref_model model;  // command arrival windows

  // Mask of each domain: in force before the pending write (old) and after it (new)
  logic [31:0] mask_old[NUM_PD];
  logic [31:0] mask_new[NUM_PD];
  int mask_cmd[NUM_PD];  // command number of the pending mask write, -1 none
  // Masked level in the previous cycle: may be 0 / may be 1; last cycle it was certain, and how
  bit pcan0[NUM_PD];
  bit pcan1[NUM_PD];
  longint cert_t[NUM_PD];
  bit cert_v[NUM_PD];
  // Edges since the last clear that may not have been cleared: set window and certainty.
  // Index NUM_PD holds every domain's edges (IRQ_RAW bit 5)
  longint e_lo[NUM_PD+1][$];
  longint e_hi[NUM_PD+1][$];
  bit e_sure[NUM_PD+1][$];
  int clr_cmd[NUM_PD+1];  // last clear's command number, -1 none since reset

  function new(arp_ref_model model);
    this.model = model;
    reset();
  endfunction

  function void reset();
    for (int d = 0; d <= NUM_PD; d++) begin
      e_lo[d].delete();
      e_hi[d].delete();
      e_sure[d].delete();
      clr_cmd[d] = -1;
      if (d == NUM_PD) continue;
      mask_old[d] = '0;
      mask_new[d] = '0;
      mask_cmd[d] = -1;
      pcan0[d]    = 1'b1;
      pcan1[d]    = 1'b0;
      cert_t[d]   = 0;
      cert_v[d]   = 1'b0;
    end
  endfunction

  // A PD_WAKE_MASK write of domain d (command n) changed the mask from old_m to new_m.
  function void mask_written(int unsigned d, logic [31:0] old_m, logic [31:0] new_m, int n);
    // An earlier pending write is in force by the time this one arrives
    mask_old[d] = (mask_cmd[d] >= 0) ? mask_new[d] : old_m;
    mask_new[d] = new_m;
    mask_cmd[d] = n;
  endfunction

  // A clear (command n) of domain d's PD_WAKE bit; d = NUM_PD: of IRQ_RAW bit 5.
  function void cleared(int unsigned d, int n);
    longint lo;
    lo         = model.cmd_lo(n);
    clr_cmd[d] = n;
    // Edges set certainly before the clear's earliest arrival are gone
    for (int i = e_lo[d].size() - 1; i >= 0; i--) begin
      if (e_hi[d][i] < lo) begin
        e_lo[d].delete(i);
        e_hi[d].delete(i);
        e_sure[d].delete(i);
      end
    end
  endfunction

  function void add_edge(int unsigned d, longint lo, longint hi, bit sure);
    for (int x = 0; x < 2; x++) begin
      int unsigned k;
      k = (x == 0) ? d : NUM_PD;
      // Bounded lists: the oldest edge merges into the next (a wider, uncertain window)
      if (e_lo[k].size() >= MAX_EDGES) begin
        e_lo[k][1]   = e_lo[k][0];
        e_sure[k][1] = 1'b0;
        e_lo[k].delete(0);
        e_hi[k].delete(0);
        e_sure[k].delete(0);
      end
      e_lo[k].push_back(lo);
      e_hi[k].push_back(hi);
      e_sure[k].push_back(sure);
    end
  endfunction

  // Every aon_clk cycle, with the wake pins the monitor sees.
  function void tick(longint now, logic [31:0] pins);
    for (int d = 0; d < NUM_PD; d++) begin
      bit lv_old;
      bit lv_new;
      bit can0;
      bit can1;
      lv_old = |(pins & mask_old[d]);
      lv_new = |(pins & mask_new[d]);
      can0   = !lv_new;
      can1   = lv_new;
      if (mask_cmd[d] >= 0) begin
        longint lo;
        longint hi;
        lo = model.cmd_lo(mask_cmd[d]);
        hi = model.cmds.cmd_hi[mask_cmd[d]];
        if (now < lo) begin
          can0 = !lv_old;
          can1 = lv_old;
        end else if (hi != INF && now > hi) begin
          mask_old[d] = mask_new[d];
          mask_cmd[d] = -1;
        end else begin
          can0 = !lv_old || !lv_new;
          can1 = lv_old || lv_new;
        end
      end
      if (pcan0[d] && can1) begin
        if (!pcan1[d] && !can0) add_edge(d, now + WK_SET_MIN, now + WK_SET_MAX, 1'b1);
        else add_edge(d, now + 1, now + WK_SET_MAX, 1'b0);
      end
      // Certainly 0 before an uncertain stretch and certainly 1 after it: an edge happened
      if (can1 && !can0 && pcan0[d] && pcan1[d] && !cert_v[d]) begin
        add_edge(d, cert_t[d] + 2, now + WK_SET_MAX, 1'b1);
      end
      if (can0 != can1) begin
        cert_t[d] = now;
        cert_v[d] = can1;
      end
      pcan0[d] = can0;
      pcan1[d] = can1;
    end
  endfunction

  // Expected bit d (NUM_PD: IRQ_RAW bit 5) of a read sampled between x_lo and x_hi: v and
  // whether it is predicted.
  function void expect_bit(int unsigned d, longint x_lo, longint x_hi, output bit v,
                           output bit known);
    longint c_lo;
    longint c_hi;
    bit     maybe;
    c_lo = NEG;
    c_hi = NEG;
    if (clr_cmd[d] >= 0) begin
      c_lo = model.cmd_lo(clr_cmd[d]);
      c_hi = model.cmds.cmd_hi[clr_cmd[d]];
    end
    v     = 1'b0;
    maybe = 1'b0;
    foreach (e_lo[d][i]) begin
      if (e_sure[d][i] && e_hi[d][i] <= x_lo && c_hi != INF && e_lo[d][i] >= c_hi) v = 1'b1;
      if (!(e_hi[d][i] < c_lo) && !(e_lo[d][i] > x_hi)) maybe = 1'b1;
    end
    known = v || !maybe;
  endfunction
endclass
