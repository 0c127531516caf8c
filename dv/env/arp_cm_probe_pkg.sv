// Storage of the clock frequency monitors' observations (specification: clock frequency
// monitors): per aon_clk cycle the register strobe of range 14, every monitor's status and fault
// pulses, the PLL manager's judged levels, the monitor faults it receives and its fallback
// requests, sampled at the rising edge that ends the cycle by the test bench; and the time of
// every rising edge of each monitored clock (the PLL clocks, then the reference clock), which
// the test bench generates. The clock monitor model reads it; expected values come from that
// model and the specification, the design's signals are only what it checks.
package arp_cm_probe_pkg;
  localparam int unsigned MAXM = 9;  // monitors: up to 8 PLLs and the reference clock
  localparam int unsigned EDGE_KEEP = 256;  // rising edge times kept per clock

  typedef struct {
    longint          t;          // cycle count of the probe
    realtime         rt;         // time of the rising edge that ends the cycle
    logic            rst_n;      // the block's aon reset
    logic            wr;         // range 14 strobes of the cycle
    logic            rd;
    logic [9:0]      addr;
    logic [3:0]      strb;
    logic [31:0]     wdata;
    logic [31:0]     sts[MAXM];  // status of each monitor (CM_STATUS layout, [23] zero)
    logic [1:0]      evt[MAXM];  // fault pulses: [0] range, [1] no edge
    logic [MAXM-1:0] judged;     // the PLL manager's judged level of each PLL
    logic [MAXM-1:0] mon_fault;  // the fault pulse the PLL manager receives
    logic [MAXM-1:0] fb_req;     // the PLL manager's fallback request
  } smp_t;

  bit on;  // the test bench records samples (set by the clock monitor tests)
  longint n_cycle;
  smp_t q[$];
  realtime edge_t[MAXM][$];  // recent rising edges of each monitored clock
  longint n_edge[MAXM];  // rising edges since time zero

  function automatic void add_edge(int unsigned m);
    n_edge[m]++;
    edge_t[m].push_back($realtime);
    if (edge_t[m].size() > EDGE_KEEP) void'(edge_t[m].pop_front());
  endfunction

  // Rising edges of clock m up to time t: lo counts those before t, hi those at or before t (an
  // edge at t itself may or may not be seen by a flop clocked at t). Valid for t within the kept
  // edges; ok is 0 otherwise.
  function automatic void edges_at(int unsigned m, realtime t, output longint lo, output longint hi,
                                   output bit ok);
    longint n_after;
    longint n_at;
    n_after = 0;
    n_at    = 0;
    ok      = 1'b1;
    for (int i = edge_t[m].size() - 1; i >= 0; i--) begin
      if (edge_t[m][i] > t) n_after++;
      else if (edge_t[m][i] == t) n_at++;
      else break;
    end
    if (n_after + n_at >= edge_t[m].size() && edge_t[m].size() >= EDGE_KEEP) ok = 1'b0;
    hi = n_edge[m] - n_after;
    lo = hi - n_at;
  endfunction

  // Number of rising edges of clock m in (t0, t1] and the longest gap between consecutive edges
  // (from t0 to the first, between edges, and from the last to t1)
  function automatic void edges_in(int unsigned m, realtime t0, realtime t1, output longint n,
                                   output realtime gap);
    realtime last;
    n    = 0;
    gap  = 0.0;
    last = t0;
    foreach (edge_t[m][i]) begin
      if (edge_t[m][i] <= t0 || edge_t[m][i] > t1) continue;
      n++;
      if (edge_t[m][i] - last > gap) gap = edge_t[m][i] - last;
      last = edge_t[m][i];
    end
    if (t1 - last > gap) gap = t1 - last;
  endfunction

  // Time of the j-th rising edge (j >= 1) of clock m after time t; -1.0 if not yet seen
  function automatic realtime nth_after(int unsigned m, realtime t, int unsigned j);
    int unsigned c;
    c = 0;
    foreach (edge_t[m][i]) begin
      if (edge_t[m][i] <= t) continue;
      c++;
      if (c == j) return edge_t[m][i];
    end
    return -1.0;
  endfunction
endpackage
