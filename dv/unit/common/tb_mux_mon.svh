// Clock monitor of a glitch-free mux output. Measures every high and low phase of clk_o and
// checks it against the sources involved:
// - steady state (one source s, no switch in flight): high == hi[s] and low == lo[s];
// - during a switch over the sources in allow: every high phase is exactly a full high phase of
//   one of them (an output pulse is one source pulse, gated only while that source is low), and
//   every low phase is at least the shorter phase of any of them; while a stopped-high old source
//   is being released, a high phase of at least stuck_min is also accepted (it ends when the
//   forced release clears the enable, after the timeout).
// No phase may be zero or unknown.
class tb_mux_mon;
  string                   name;
  virtual tb_mux_if        vif;
  tb_clk_src               src                                                               [16];
  int unsigned             num_src;
  bit                      armed;
  int                      steady;  // source in steady state, -1 while a switch is in flight
  logic             [15:0] allow;  // sources involved in the switch in flight
  bit                      stuck_high_ok;
  longint                  stuck_min;
  longint                  last_t;
  longint                  n_rise;
  longint                  n_phase;
  longint                  tol;

  function new(string name, virtual tb_mux_if vif, int unsigned num_src);
    this.name     = name;
    this.vif      = vif;
    this.num_src  = num_src;
    armed         = 1'b0;
    steady        = -1;
    allow         = '0;
    stuck_high_ok = 1'b0;
    stuck_min     = 0;
    last_t        = 0;
    n_rise        = 0;
    n_phase       = 0;
    tol           = 1;
  endfunction

  function bit near(longint a, longint b);
    return (a >= b - tol) && (a <= b + tol);
  endfunction

  function void check_phase(bit was_high, longint len);
    longint min_phase = -1;
    bit     ok = 1'b0;
    n_phase++;
    n_checked++;
    if (len <= 0) begin
      check_fail($sformatf("%s: zero-width %s pulse on clk_o", name, was_high ? "high" : "low"));
      return;
    end
    if (steady >= 0) begin
      if (was_high && !near(len, src[steady].hi_ps))
        check_fail($sformatf(
                   "%s: high phase %0d ps, source %0d high phase is %0d ps",
                   name,
                   len,
                   steady,
                   src[steady].hi_ps
                   ));
      if (!was_high && !near(len, src[steady].lo_ps))
        check_fail($sformatf(
                   "%s: low phase %0d ps, source %0d low phase is %0d ps",
                   name,
                   len,
                   steady,
                   src[steady].lo_ps
                   ));
      return;
    end
    for (int s = 0; s < num_src; s++) begin
      if (allow[s]) begin
        if (was_high && near(len, src[s].hi_ps)) ok = 1'b1;
        if (min_phase < 0 || src[s].hi_ps < min_phase) min_phase = src[s].hi_ps;
        if (src[s].lo_ps < min_phase) min_phase = src[s].lo_ps;
      end
    end
    if (was_high) begin
      if (stuck_high_ok && len >= stuck_min) ok = 1'b1;
      if (!ok)
        check_fail($sformatf(
                   {
                     "%s: high phase %0d ps during a switch over ",
                     "sources %b matches no source high phase"
                   },
                   name,
                   len,
                   allow
                   ));
    end else if (len < min_phase - tol) begin
      check_fail($sformatf(
                 "%s: low phase %0d ps during a switch over sources %b, shorter than %0d ps",
                 name,
                 len,
                 allow,
                 min_phase
                 ));
    end
  endfunction

  task run();
    longint t;
    forever begin
      @(vif.clk_o);
      t = now_ps();
      if ($isunknown(vif.clk_o)) begin
        if (armed) check_fail($sformatf("%s: clk_o unknown", name));
      end else begin
        if (vif.clk_o) n_rise++;
        if (armed) check_phase(!vif.clk_o, t - last_t);
      end
      last_t = t;
    end
  endtask

  function void start();
    fork
      run();
    join_none
  endfunction

endclass
