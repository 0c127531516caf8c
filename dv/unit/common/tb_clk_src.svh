// Free-running test-bench clock on one bit of a tb_src_clk_if: high and low phase in ps, start
// phase, period changes between cycles, and a stop at a chosen level (a PLL that lost lock).
class tb_clk_src;
  virtual tb_src_clk_if vif;
  int                   idx;
  longint               hi_ps;
  longint               lo_ps;
  longint               phase_ps;
  bit                   stop_req;  // hold the clock once it reaches stop_level
  bit                   stop_level;
  bit                   stopped;  // the clock is held
  longint               edges;  // rising edges driven

  function new(virtual tb_src_clk_if vif, int idx, longint hi_ps, longint lo_ps, longint phase_ps);
    this.vif      = vif;
    this.idx      = idx;
    this.hi_ps    = hi_ps;
    this.lo_ps    = lo_ps;
    this.phase_ps = phase_ps;
    stop_req      = 1'b0;
    stop_level    = 1'b0;
    stopped       = 1'b0;
    edges         = 0;
  endfunction

  function longint period_ps();
    return hi_ps + lo_ps;
  endfunction

  // Holds the clock at its current level while a stop at this level is requested.
  task hold_if_stopped(bit level);
    if (stop_req && stop_level == level) begin
      stopped = 1'b1;
      while (stop_req) delay_ps(200);
      stopped = 1'b0;
    end
  endtask

  task run();
    vif.clk[idx] = 1'b0;
    delay_ps(phase_ps);
    forever begin
      hold_if_stopped(1'b0);
      vif.clk[idx] = 1'b1;
      edges++;
      delay_ps(hi_ps);
      hold_if_stopped(1'b1);
      vif.clk[idx] = 1'b0;
      delay_ps(lo_ps);
    end
  endtask

  function void start();
    fork
      run();
    join_none
  endfunction

endclass
