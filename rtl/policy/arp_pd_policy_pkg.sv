// Types shared by the domain policy unit (arp_pd_policy) and its sub-modules.
// Function : the transition state machine's states, and the outcome of a cycle that the target
//            sub-modules (request queue, dynamic target, external holds) take from it.
// Latency  : none (types only).
// Handshake: none.
package arp_pd_policy_pkg;

  import arp_pkg::*;

  // Transition state machine (arp_pd_fsm)
  typedef enum logic [2:0] {
    ST_IDLE  = 3'd0,  // settled, no transition
    ST_ENTRY = 3'd1,  // device channel entry into the target mode
    ST_SEQ   = 3'd2,  // switch sequencer request
    ST_EXIT  = 3'd3,  // device channel exit to ON (after DONE to ON, or after a clock deny)
    ST_FAULT = 3'd4,  // waiting for the sequencer to report the fault cleared
    ST_FCLR  = 3'd5   // fault clear: device entry to OFF before the sequencer's clear
  } arp_pol_st_e;

  // Outcome of the state machine's cycle (combinational, valid in the cycle it happens). A
  // DENIED or ABORTED completion cancels the own target (it becomes the settled mode); a FAULT
  // sets the software target to OFF; all three drop the system target.
  typedef struct packed {
    arp_result_e result;      // result of a transition completing now; RES_NONE: none completes
    logic        fault;       // the domain enters FAULT
    logic        clr_denied;  // a fault clear's device entry was denied (not a completion)
    arp_mode_e   mode;        // settled mode of the next cycle
  } arp_pol_res_t;

endpackage
