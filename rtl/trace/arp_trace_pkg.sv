// Transition trace buffer package.
// Function : the record format, the record types, the trace's configuration and status between
//            its register file and its datapath, and the source numbering (the arbiter's order:
//            power domains, DVFS domains, PLLs, sensors, the emergency, the system move, the sleep
//            entry, the wake, the security violation, the clock monitors, the droop throttles).
// Latency  : none (types and constant functions only).
// Handshake: none.
package arp_trace_pkg;

  import arp_pkg::*;

  localparam int unsigned TR_TS_W = 32;  // timestamp bits of a record
  localparam int unsigned TR_TYPE_W = 4;
  localparam int unsigned TR_INST_W = 6;
  localparam int unsigned TR_PAY_W = 22;
  localparam int unsigned TR_REC_W = 64;
  localparam int unsigned TR_NUM_TYPE = 13;  // types 0 to 12 are written
  localparam int unsigned TR_TYPE_SET_W = 16;  // a set of types, bit per type value
  localparam int unsigned TR_FIFO_DEPTH = 4;
  localparam int unsigned TR_LOST_W = 16;
  localparam int unsigned TR_POST_W = 16;
  localparam int unsigned TR_PTR_W = 16;  // pointer fields of the registers
  localparam int unsigned TR_SRC_FIXED = 6;  // sources with one instance, and the reference
                                             // clock's monitor

  typedef enum logic [TR_TYPE_W-1:0] {
    TR_T_PD         = 4'd0,   // power domain transition end
    TR_T_DVFS       = 4'd1,   // DVFS point reached (or a regulator timeout)
    TR_T_PLL_LOCK   = 4'd2,   // PLL locked (or ERROR)
    TR_T_PLL_LOSS   = 4'd3,   // PLL lock loss
    TR_T_PLL_RELOCK = 4'd4,   // PLL locked (or ERROR) after a loss
    TR_T_THERM      = 4'd5,   // thermal level change
    TR_T_EMG        = 4'd6,   // thermal emergency step
    TR_T_SYS_MOVE   = 4'd7,   // system state move
    TR_T_SLEEP      = 4'd8,   // sleep entry (the sleep acknowledge rose)
    TR_T_WAKE       = 4'd9,   // wake (sleep exit completed)
    TR_T_SEC        = 4'd10,  // security violation
    TR_T_CLKMON     = 4'd11,  // clock monitor fault
    TR_T_DROOP      = 4'd12   // droop throttle
  } arp_tr_type_e;

  typedef struct packed {
    logic [TR_TS_W-1:0]   ts;     // low timestamp bits in the event's cycle
    arp_tr_type_e         rtype;
    logic [TR_INST_W-1:0] inst;   // instance of the source
    logic [TR_PAY_W-1:0]  pay;
  } arp_tr_rec_t;

  // Trigger state of TR_STATUS [6:5]; the register holds IDLE, TRIGGERED or DONE, and IDLE reads
  // as ARMED while the trigger is enabled.
  typedef enum logic [1:0] {
    TR_TRIG_IDLE      = 2'd0,
    TR_TRIG_ARMED     = 2'd1,
    TR_TRIG_TRIGGERED = 2'd2,
    TR_TRIG_DONE      = 2'd3
  } arp_tr_trig_e;

  // Register file -> datapath
  typedef struct packed {
    logic                     en;          // capture
    logic                     stop;        // 1: stop when full, 0: wrap
    logic                     trig_en;     // the trigger armed
    logic [TR_TYPE_SET_W-1:0] type_en;     // bit t: type t captured
    logic [MAX_PD-1:0]        pd_mask;     // bit d: type 0 of domain d captured
    logic [TR_TYPE_SET_W-1:0] trig_types;  // bit t: type t is a trigger type
    logic [TR_POST_W-1:0]     trig_post;   // records written after the trigger record
  } arp_tr_cfg_t;

  // Datapath -> register file
  typedef struct packed {
    logic                 init_done;   // the clear walk is over
    logic                 wrap;        // the ring wrapped since the restart
    logic                 stop_full;   // stopped when full
    logic                 stop_trig;   // stopped by the trigger
    arp_tr_trig_e         trig_st;
    logic [TR_PTR_W-1:0]  wptr;        // next word written
    logic                 trig_valid;  // a trigger record was written
    logic [TR_PTR_W-1:0]  trig_pos;    // its word
    logic [TR_LOST_W-1:0] lost;        // records lost, saturating
  } arp_tr_sts_t;

  // Source numbering (the arbiter's order)
  function automatic int unsigned tr_num_src(int unsigned num_pd, int unsigned num_dvfs,
                                             int unsigned num_pll, int unsigned num_sensor);
    return num_pd + 2 * num_dvfs + 2 * num_pll + num_sensor + TR_SRC_FIXED;
  endfunction

  function automatic int unsigned tr_base_pll(int unsigned num_pd, int unsigned num_dvfs);
    return num_pd + num_dvfs;
  endfunction

  function automatic int unsigned tr_base_ts(int unsigned num_pd, int unsigned num_dvfs,
                                             int unsigned num_pll);
    return num_pd + num_dvfs + num_pll;
  endfunction

  function automatic int unsigned tr_base_x(int unsigned num_pd, int unsigned num_dvfs,
                                            int unsigned num_pll, int unsigned num_sensor);
    return num_pd + num_dvfs + num_pll + num_sensor;
  endfunction

  // Offsets of the single sources after tr_base_x, then the clock monitors and the droop sources
  localparam int unsigned TR_X_EMG = 0;
  localparam int unsigned TR_X_MOVE = 1;
  localparam int unsigned TR_X_SLEEP = 2;
  localparam int unsigned TR_X_WAKE = 3;
  localparam int unsigned TR_X_SEC = 4;
  localparam int unsigned TR_X_CLKMON = 5;

endpackage
