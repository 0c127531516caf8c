// Ring-oscillator monitor model, one monitor (specification: integration, ring oscillator
// monitors): four-phase request / acknowledge with a count, on its own clock (asynchronous to
// aon_clk). A request seen high starts a measurement: lat_min to lat_max model cycles later the
// count is driven, one model cycle after that the acknowledge rises; the count holds while the
// acknowledge is high; rel_lat model cycles after the request falls the acknowledge falls and the
// count pins take a random value (a count sampled outside the acknowledge is caught). The count
// is a function of the rail: gain counts per voltage code of the code the regulator model of the
// monitor's DVFS domain last acknowledged, plus skew (slow silicon: negative, fast: positive),
// saturated to 16 bits. Fault knobs: never_ack (no answer while set), late_ns (the answer comes
// that long after the request instead, e.g. past the AVS timeout).
class arp_rosc_model;
  string                      name;
  virtual arp_avs_intf        vif;
  arp_vreg_model              vreg;  // regulator model of the monitor's DVFS domain
  int unsigned                k;  // DVFS domain
  int unsigned                m;  // monitor
  int unsigned                period_ps;  // model clock
  int unsigned                phase_ps;
  // Count function and knobs
  int                         gain;
  int                         skew;
  int unsigned                lat_min;
  int unsigned                lat_max;
  int unsigned                rel_lat;
  bit                         never_ack;
  int unsigned                late_ns;  // 0: answer after lat_min..lat_max
  // Observation
  int unsigned                n_req;  // requests seen
  int unsigned                n_ack;  // acknowledges given
  logic                [15:0] last_cnt;  // count of the last acknowledge
  logic                [ 7:0] last_code;  // rail code it was computed from
  realtime                    t_req_rise;
  realtime                    t_ack_rise;

  function new(string name, int unsigned k, int unsigned m);
    this.name = name;
    this.k    = k;
    this.m    = m;
    period_ps = 3100 + 230 * (k * NUM_ROSC + m);
    phase_ps  = 170 + 410 * m + 90 * k;
    vif       = null;
    vreg      = null;
    gain      = 16;
    skew      = 0;
    lat_min   = 4;
    lat_max   = 12;
    rel_lat   = 2;
    never_ack = 1'b0;
    late_ns   = 0;
    n_req     = 0;
    n_ack     = 0;
    last_cnt  = '0;
    last_code = '0;
  endfunction

  // Rail code the count is computed from: the regulator model's last acknowledged code
  function logic [7:0] rail();
    if (vreg == null || !vreg.rail_known) return 8'h00;
    return vreg.rail;
  endfunction

  // Count the monitor measures at rail code v
  function logic [15:0] count_at(logic [7:0] v);
    int c;
    c = gain * int'(v) + skew;
    if (c < 0) c = 0;
    if (c > 65535) c = 65535;
    return 16'(c);
  endfunction

  task tick_clk();
    #(period_ps * 1ps);
  endtask

  task run();
    int unsigned w;
    vif.rosc_ack[k][m] = 1'b0;
    vif.rosc_cnt[k][m] = 16'($urandom);
    #(phase_ps * 1ps);
    forever begin
      // Idle: wait for the request
      while (vif.rosc_req[k][m] !== 1'b1) tick_clk();
      n_req++;
      t_req_rise = $realtime;
      if (late_ns != 0) begin
        #(late_ns * 1ns);
      end else begin
        w = $urandom_range(lat_max, lat_min);
        repeat (w) tick_clk();
      end
      while (never_ack) tick_clk();
      last_code          = rail();
      last_cnt           = count_at(last_code);
      vif.rosc_cnt[k][m] = last_cnt;
      tick_clk();
      vif.rosc_ack[k][m] = 1'b1;
      t_ack_rise         = $realtime;
      n_ack++;
      while (vif.rosc_req[k][m] === 1'b1) tick_clk();
      repeat (rel_lat) tick_clk();
      vif.rosc_ack[k][m] = 1'b0;
      tick_clk();
      vif.rosc_cnt[k][m] = 16'($urandom);
    end
  endtask
endclass
