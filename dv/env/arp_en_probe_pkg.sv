// Per-cycle observations of the energy unit's ports (specification: energy counters and budget
// throttling, ports and cycle behaviour), written by the probe bound into arp_energy and read by
// the energy reference model. The unit's inputs (register strobes of both ranges, the policy
// units' and DVFS controllers' status, the thermal caps) are the model's inputs, as the
// specification defines them; the unit's outputs (read data, interrupt event bits, cap output)
// are only compared with the model, never used by it.
package arp_en_probe_pkg;
  localparam int unsigned MAXPD = 32;
  localparam int unsigned MAXK = 4;

  // Values in one aon_clk cycle t (sampled at the edge that ends it)
  typedef struct packed {
    logic                  rst_n;  // the unit's reset input (power-on reset, synchronized)
    logic [1:0]            wr;     // write strobe: [0] energy range, [1] second energy range
    logic [1:0]            rd;     // read strobe
    logic [1:0][9:0]       addr;   // byte offset in the range
    logic [1:0][3:0]       strb;
    logic [1:0][31:0]      wdata;
    logic [1:0][31:0]      rdata;  // read data output in cycle t (of a read in cycle t - 1)
    logic [1:0][7:0]       evt;    // interrupt event bits of each range
    logic [MAXPD-1:0][1:0] mode;   // policy unit status: settled mode (arp_mode_e)
    logic [MAXPD-1:0]      idle;   // policy unit status: clock-gated idle
    logic [MAXK-1:0][3:0]  volt;   // DVFS status: voltage point
    logic [MAXK-1:0][3:0]  freq;   // DVFS status: frequency point
    logic [MAXK-1:0][3:0]  req;    // DVFS status: requested index
    logic [MAXK-1:0][3:0]  thcap;  // thermal manager's cap
    logic [MAXK-1:0][3:0]  cap;    // the unit's cap output
  } smp_t;

  bit present;  // the probe is bound and running
  smp_t q[$];  // cycles not yet taken by the model, oldest first

  // Counter deposit of the saturation test (a bench write: 2^48 - 1 is some 2^24 cycles from a
  // clear at the largest weight). A test sets dep_mask, dep_val and dep_req; the bench writes the
  // counters of dep_mask with dep_val just after the next rising edge (the cycle that edge starts
  // shows them, saturation flag 0), clears dep_req and sets dep_done; the energy model takes the
  // same values for that cycle once it has taken the cycle before it, and clears dep_done.
  bit dep_req;
  bit dep_done;
  logic [MAXPD-1:0] dep_mask;
  logic [MAXPD-1:0][47:0] dep_val;
endpackage
