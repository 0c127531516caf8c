// Reference model, event bits: a set of write-one-to-clear status bits, each set by events whose
// cycle the model knows only as a window (lo .. hi: the bit is set at some cycle in it) and which
// may be certain or only possible, and cleared by W1C writes that take effect in their command's
// arrival window (an event in the clear's cycle wins). A read that samples between x_lo and x_hi
// is predicted only when every allowed timing gives the same value.
class arp_ref_evt_bits;

  localparam longint INF = 64'h3FFF_FFFF_FFFF_FFFF;
  localparam longint NEG = -64'sd1000000;
  localparam int MAX_EDGES = 64;

  arp_ref_model m;
  int unsigned  n;
  // Events since the last clear that may not have been cleared, per bit
  longint       e_lo   []                                                      [$];
  longint       e_hi   []                                                      [$];
  bit           e_sure []                                                      [$];
  int           clr_cmd[];  // last clear's command number, -1 none since reset

  function new(arp_ref_model m, int unsigned n);
    this.m  = m;
    this.n  = n;
    e_lo    = new[n];
    e_hi    = new[n];
    e_sure  = new[n];
    clr_cmd = new[n];
    reset();
  endfunction

  function void reset();
    for (int b = 0; b < n; b++) begin
      e_lo[b].delete();
      e_hi[b].delete();
      e_sure[b].delete();
      clr_cmd[b] = -1;
    end
  endfunction

  // An event of bit b in lo .. hi (hi INF: not yet bounded); returns its index.
  function int add(int unsigned b, longint lo, longint hi, bit sure);
    // Bounded lists: the oldest event merges into the next (a wider, uncertain window)
    if (e_lo[b].size() >= MAX_EDGES) begin
      e_lo[b][1]   = e_lo[b][0];
      e_sure[b][1] = 1'b0;
      e_lo[b].delete(0);
      e_hi[b].delete(0);
      e_sure[b].delete(0);
    end
    e_lo[b].push_back(lo);
    e_hi[b].push_back(hi);
    e_sure[b].push_back(sure);
    return e_lo[b].size() - 1;
  endfunction

  // The open events of bit b (hi INF) end by hi.
  function void bound(int unsigned b, longint hi);
    foreach (e_hi[b][i]) if (e_hi[b][i] == INF) e_hi[b][i] = hi;
  endfunction

  // A W1C write (command k) clears bit b.
  function void cleared(int unsigned b, int k);
    longint lo;
    lo         = m.cmds.cmd_lo(k);
    clr_cmd[b] = k;
    // Events set certainly before the clear's earliest arrival are gone
    for (int i = e_lo[b].size() - 1; i >= 0; i--) begin
      if (e_hi[b][i] < lo) begin
        e_lo[b].delete(i);
        e_hi[b].delete(i);
        e_sure[b].delete(i);
      end
    end
  endfunction

  // Expected bit b of a read sampled between x_lo and x_hi: v and whether it is predicted.
  function void expect_bit(int unsigned b, longint x_lo, longint x_hi, output bit v,
                           output bit known);
    longint c_lo;
    longint c_hi;
    bit     maybe;
    c_lo = NEG;
    c_hi = NEG;
    if (clr_cmd[b] >= 0) begin
      c_lo = m.cmds.cmd_lo(clr_cmd[b]);
      c_hi = m.cmds.cmd_hi[clr_cmd[b]];
    end
    v     = 1'b0;
    maybe = 1'b0;
    foreach (e_lo[b][i]) begin
      if (e_sure[b][i] && e_hi[b][i] <= x_lo && c_hi != INF && e_lo[b][i] >= c_hi) v = 1'b1;
      if (!(e_hi[b][i] < c_lo) && !(e_lo[b][i] > x_hi)) maybe = 1'b1;
    end
    known = v || !maybe;
  endfunction
endclass
