// Clock monitor on one gated output clock: flags any high or low phase shorter than the shortest
// phase the clock's configuration allows (given by the environment, in ns). A gate closing or
// opening, a divider change or a source switch must never cut a phase shorter than that.
module arp_gclk_mon (
    input  logic gclk,
    input  logic en,
    input  real  min_phase_ns,
    output int   n_runt
);
  realtime t_rise;
  realtime t_fall;
  realtime tol;

  initial begin
    n_runt = 0;
    t_rise = -1.0;
    t_fall = -1.0;
    tol    = 0.01;
  end

  always @(posedge gclk) begin
    if (en && t_fall >= 0.0 && ($realtime - t_fall) < min_phase_ns - tol) begin
      n_runt++;
      $error("CLOCK MONITOR %m: low phase %.3f ns, shortest allowed %.3f ns", $realtime - t_fall,
             min_phase_ns);
    end
    t_rise = $realtime;
  end

  always @(negedge gclk) begin
    if (en && t_rise >= 0.0 && ($realtime - t_rise) < min_phase_ns - tol) begin
      n_runt++;
      $error("CLOCK MONITOR %m: high phase %.3f ns, shortest allowed %.3f ns", $realtime - t_rise,
             min_phase_ns);
    end
    t_fall = $realtime;
  end
endmodule
