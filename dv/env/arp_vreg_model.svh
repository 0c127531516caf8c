// Voltage regulator model, one channel (specification: integration, voltage regulator):
// four-phase request/acknowledge. The acknowledge rises a random delay (ack_min to ack_max
// aon_clk cycles) after the request is seen high, when the rail has settled at the code, and falls
// a random delay (rel_min to rel_max) after the request falls. never_ack (or the next fail_next
// requests) leaves the acknowledge low; never_release keeps it high after the request falls.
// rail is the code the rail settled at (last acknowledged code; rail_known once one was).
class arp_vreg_model;
  string                     name;
  virtual arp_pmu_intf       vif;  // for the code pins (set by the unit environment)
  int unsigned               idx;  // DVFS domain of this channel
  int unsigned               ack_min;
  int unsigned               ack_max;
  int unsigned               rel_min;
  int unsigned               rel_max;
  bit                        never_ack;
  int unsigned               fail_next;
  bit                        never_release;
  logic                      ack;
  logic                [7:0] rail;
  bit                        rail_known;
  int unsigned               cnt;
  int unsigned               wait_n;  // delay of the phase in progress (0: never)
  logic                      req_q;
  int unsigned               n_req;  // request rising edges since reset

  function new(string name);
    this.name     = name;
    vif           = null;
    idx           = 0;
    ack_min       = 10;
    ack_max       = 10;
    rel_min       = 1;
    rel_max       = 1;
    never_ack     = 1'b0;
    fail_next     = 0;
    never_release = 1'b0;
    reset();
  endfunction

  function void reset();
    ack        = 1'b0;
    rail       = 8'h00;
    rail_known = 1'b0;
    cnt        = 0;
    wait_n     = 0;
    req_q      = 1'b0;
    n_req      = 0;
  endfunction

  function void tick(logic req);
    if (req === 1'b1 && req_q !== 1'b1) begin
      n_req++;
      cnt = 0;
      if (never_ack) wait_n = 0;
      else if (fail_next > 0) begin
        fail_next--;
        wait_n = 0;
      end else wait_n = $urandom_range(ack_max, ack_min) + 1;
    end else if (req !== 1'b1 && req_q === 1'b1) begin
      cnt    = 0;
      wait_n = never_release ? 0 : $urandom_range(rel_max, rel_min) + 1;
    end
    req_q = req;
    if (req === 1'b1 && !ack) begin
      cnt++;
      if (wait_n != 0 && cnt >= wait_n) begin
        ack = 1'b1;
        if (vif != null) begin
          rail       = vif.vreg_code[idx];
          rail_known = 1'b1;
        end
      end
    end else if (req !== 1'b1 && ack) begin
      cnt++;
      if (wait_n != 0 && cnt >= wait_n) ack = 1'b0;
    end
  endfunction
endclass
