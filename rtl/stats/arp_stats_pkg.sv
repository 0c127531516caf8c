// Types and constants of the statistics unit (arp_stats) and its sub-modules.
// Function : counter indices (the ST_SEL values), widths, the layout of a domain's RAM word
//            (counters 0 to 12 and their saturation flags), the width of the pending counters
//            for a configuration, and the domain's registered inputs.
// Latency  : none (types and constant functions only).
// Handshake: none.
package arp_stats_pkg;

  import arp_pkg::*;

  // ----------------------------------------------------------------------------------------------
  // Counters of a domain, by ST_SEL index
  // ----------------------------------------------------------------------------------------------
  localparam int unsigned ST_NUM_CLS = 5;  // state classes (arp_en_cls_e)
  localparam int unsigned ST_IDX_W = 4;  // ST_SEL field
  localparam int unsigned ST_I_RES = 0;  // RES[c] at index c
  localparam int unsigned ST_I_ENT = 5;  // ENT[c] at index 5 + c
  localparam int unsigned ST_I_DENIED = 10;
  localparam int unsigned ST_I_ABORTED = 11;
  localparam int unsigned ST_I_FAULT = 12;
  localparam int unsigned ST_I_LONG_UP = 13;
  localparam int unsigned ST_I_LONG_DOWN = 14;
  localparam int unsigned ST_NUM_RAM = 13;  // counters 0 to 12 are in the RAM
  localparam int unsigned ST_NUM_EV = ST_NUM_RAM - ST_NUM_CLS;  // 32-bit counters 5 to 12

  localparam int unsigned ST_RES_W = 48;  // residency
  localparam int unsigned ST_EV_W = 32;  // entries and results
  localparam int unsigned ST_LONG_W = 32;  // transition length and longest values
  localparam int unsigned ST_HI_W = ST_RES_W - ST_EV_W;  // high bits of a residency (16)

  // RAM word of a domain: RES[c] at [48c+47:48c], counter 5 + j at [240+32j+31:240+32j], the flag
  // of counter i at bit ST_FLAG_LSB + i
  localparam int unsigned ST_EV_LSB = ST_NUM_CLS * ST_RES_W;  // 240
  localparam int unsigned ST_FLAG_LSB = ST_EV_LSB + ST_NUM_EV * ST_EV_W;  // 496
  localparam int unsigned ST_WORD_W = ST_FLAG_LSB + ST_NUM_RAM;  // 509

  // Pending counters: a domain is flushed at least once every 6 NUM_PD counted cycles (the
  // unit's microarchitecture), so PEND_W bits hold every count since its last flush.
  function automatic int unsigned st_pend_w(int unsigned num_pd);
    return $clog2(6 * num_pd + 1);
  endfunction

  // ----------------------------------------------------------------------------------------------
  // A domain's inputs after the input registers (the status of the previous cycle)
  // ----------------------------------------------------------------------------------------------
  typedef struct packed {
    arp_en_cls_e cls;      // state class C
    logic        entry;    // X: the class differs from the one before it
    logic        busy;     // B: a transition is in progress
    logic        up;       // U: the target mode is above the settled mode
    logic        denied;   // D: a DENIED result
    logic        aborted;  // A: an ABORTED result
    logic        fault;    // F: the domain entered FAULT
  } arp_st_in_t;

endpackage
