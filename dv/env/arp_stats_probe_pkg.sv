// Observations of the statistics unit's ports (specification: statistics unit, definitions and
// cycle behaviour), written by the probe bound into arp_stats and read by the statistics
// reference model. The probe records a cycle only when something the rules read happens in it
// (a register strobe, a result pulse, a change of a domain's class, busy or direction input, the
// reset) or when the read data of the cycle before is due; every cycle not recorded has the
// level inputs of the last recorded one and no strobe or pulse, which the model applies in bulk.
package arp_stats_probe_pkg;
  localparam int unsigned MAXPD = 32;

  typedef struct packed {
    longint unsigned       t;      // cycle since the reset release (cycle 0: first with it high)
    logic                  rst_n;  // the unit's reset input
    logic                  wr;     // range 12 write strobe
    logic                  rd;     // range 12 read strobe
    logic [9:0]            addr;
    logic [3:0]            strb;
    logic [31:0]           wdata;
    logic [31:0]           rdata;  // read data output in cycle t (of a read in cycle t - 1)
    logic [7:0]            evt;    // the range's event bits (zero by the specification)
    logic [MAXPD-1:0][2:0] cls;    // k[d]: state class (arp_en_cls)
    logic [MAXPD-1:0]      busy;   // b[d]
    logic [MAXPD-1:0]      up;     // u[d]: tgt_mode > cur_mode
    logic [MAXPD-1:0]      den;    // ed[d]
    logic [MAXPD-1:0]      abt;    // ea[d]
    logic [MAXPD-1:0]      flt;    // ef[d]
  } smp_t;

  bit present;  // the probe is bound and running
  smp_t q[$];  // cycles recorded and not yet taken by the model, oldest first
  longint unsigned n_cycles;  // cycles seen by the probe
  longint unsigned n_pushed;  // cycles recorded

  // Counter deposit of the saturation test (a bench write of the RAM: 2^48 - 1 counted cycles
  // cannot be simulated): a test sets dep_d and dep_cnt (counters 0 to 12 of domain dep_d) and
  // dep_req while the unit counts nothing and no flush is in flight (STATS_CTRL.EN never set
  // since the reset, so every pending count is zero and no clear is waiting); the bench writes RAM
  // word dep_d in the specification's storage layout (RES[c] at [48c+47:48c], counter 5 + j at
  // [240+32j+31:240+32j], flags 0) just after the next rising edge, clears dep_req and sets
  // dep_done; the test then gives the same counts to the model.
  bit dep_req;
  bit dep_done;
  int unsigned dep_d;
  longint dep_cnt[13];
endpackage
