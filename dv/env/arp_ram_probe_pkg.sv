// Accesses at the ports of the RAM wrapper (arp_ram_sp, the only RAM of the block: specification,
// shared definitions of the features after release 2.0), recorded by the probe bound into every
// instance: the statistics unit's RAM (509-bit words) and the trace buffer's (64-bit words) are
// told apart by their width. Used for the checks the specifications state at the RAM port (the
// clear walk's zero write of word i in cycle i, the trace's record writes and fetches) and for the
// statistics cover points of a read or a state change in each stage of a domain's flush.
package arp_ram_probe_pkg;
  localparam int unsigned STATS_W = 509;

  typedef struct packed {
    longint unsigned t;      // cycle since the reset release of the RAM's user
    logic            we;
    logic [9:0]      addr;
    logic [63:0]     wdata;  // the low 64 bits of the written word
  } acc_t;

  bit present_stats;
  bit present_trace;
  acc_t q_stats[$];  // every access, oldest first
  acc_t q_trace[$];
  longint unsigned n_stats;
  longint unsigned n_trace;
endpackage
