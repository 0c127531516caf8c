// Observations of the trace buffer's ports (specification: transition trace buffer, interface,
// record types and payloads, capture, timing), written by the probe bound into arp_trace and read
// by the trace reference model. The probe records a cycle only when it carries something the
// rules read: a register strobe, the read data of a read in the cycle before, an event pulse of
// any source (a clock monitor fault and a droop throttle start among them), a change of a power
// domain's busy bit or of the sleep acknowledge, the range's event
// output, or the reset. With each cycle it records the status fields the records take from the
// cycle before (settled mode, effective target and busy of each domain, the sleep acknowledge).
// t_now is the probe's cycle count: every cycle below it that is not in the queue carried none of
// these, so the model steps it as a quiet cycle.
package arp_trace_probe_pkg;
  localparam int unsigned MAXPD = 32;
  localparam int unsigned MAXK = 4;
  localparam int unsigned MAXP = 8;
  localparam int unsigned MAXS = 8;

  typedef struct packed {
    longint unsigned       t;
    logic                  rst_n;
    logic                  wr;
    logic                  rd;
    logic [9:0]            addr;
    logic [3:0]            strb;
    logic [31:0]           wdata;
    logic [31:0]           rdata;           // read data output in cycle t
    logic [7:0]            evt;             // the range's event bits ([0]: the trace stopped)
    logic [31:0]           ts;              // ts_lo_i
    // Power domains: status of cycle t and of cycle t - 1, pulses of cycle t
    logic [MAXPD-1:0][1:0] cur;
    logic [MAXPD-1:0][1:0] cur_p;
    logic [MAXPD-1:0][1:0] tgt_p;
    logic [MAXPD-1:0]      busy;
    logic [MAXPD-1:0]      busy_p;
    logic [MAXPD-1:0]      fault;
    logic [MAXPD-1:0][2:0] cause;
    logic [MAXPD-1:0][2:0] abort_stage;
    logic [MAXPD-1:0][2:0] fault_code;
    logic [MAXPD-1:0][6:0] pd_evt;          // arp_pd_evt_t
    // DVFS domains
    logic [MAXK-1:0][14:0] dvfs_pay;        // type 1 payload but the FAULT bit
    logic [MAXK-1:0][1:0]  dvfs_evt;        // {fault, done}
    // PLLs
    logic [MAXP-1:0][7:0]  pll_cfg;
    logic [MAXP-1:0][7:0]  pll_loss_cnt;
    logic [MAXP-1:0][2:0]  pll_state;
    logic [MAXP-1:0][2:0]  pll_evt;         // {lock_err, loss, locked}
    // Sensors
    logic [MAXS-1:0][5:0]  ts_evt;
    logic [MAXS-1:0][1:0]  ts_level;
    logic [MAXS-1:0][9:0]  ts_avg;
    logic [MAXS-1:0]       ts_failed;
    // Emergency
    logic [3:0]            emg_evt;
    logic [1:0]            emg_step;
    logic                  emg_by_timeout;
    logic                  emg_by_trig;
    // System state
    logic [3:0]            sys_evt;         // {cmd_err, partial, wake_done, move_done}
    logic [2:0]            sys_cur;
    logic [2:0]            sys_tgt;
    logic                  sys_sleep;
    logic                  sys_sleep_p;
    logic [4:0]            sys_cause;
    // Security violation
    logic                  viol;
    logic [15:0]           viol_addr;
    logic                  viol_write;
    // Clock monitor faults (either pulse of monitor m) and droop throttle starts, each with the
    // payload input of its cycle
    logic [MAXP:0]         clkmon_evt;
    logic [MAXP:0][21:0]   clkmon_info;
    logic [MAXK-1:0]       droop_evt;
    logic [MAXK-1:0][21:0] droop_info;
  } smp_t;

  bit present;
  smp_t q[$];
  longint unsigned t_now;  // cycles since the reset release seen by the probe
  bit in_reset;  // the probe's last cycle was in reset
  longint unsigned n_pushed;
endpackage
