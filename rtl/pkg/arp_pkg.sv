// Arroyo-PMU project package.
// Function : named widths, enumerations and the structs that pass between units, plus the constant
//            step tables of the switch sequencer (PCSM transitions of the reference paper
//            "Low Power Design Using Arm Low Power IP Components", Section 6.2, Tables 1 to 3).
// Latency  : none (types and constant functions only).
// Handshake: every *_req_t / *_rsp_t pair is a four-phase level request/acknowledge in aon_clk:
//            the acknowledge follows the request's level and a request is not withdrawn before
//            it is acknowledged. Result fields are valid while the acknowledge is high.
package arp_pkg;

  // ----------------------------------------------------------------------------------------------
  // Upper bounds of the topology parameters (register fields are sized by these)
  // ----------------------------------------------------------------------------------------------
  localparam int unsigned MAX_PD = 32;  // power domains (one register bit each)
  localparam int unsigned MAX_SLOT = 4;  // device slots per domain
  localparam int unsigned MAX_CLK = 64;  // gated output clocks
  localparam int unsigned MAX_PLL = 8;  // PLLs
  localparam int unsigned MAX_DVFS = 4;  // DVFS domains
  localparam int unsigned MAX_OPP = 16;  // operating points per DVFS domain
  localparam int unsigned MAX_SENSOR = 8;  // thermal sensors
  localparam int unsigned MAX_RST = 32;  // reset domains
  localparam int unsigned MAX_WAKE = 32;  // wake inputs
  localparam int unsigned MAX_BRIDGE = 8;  // bridges (Q-Channel combiners)
  localparam int unsigned MAX_FANIN = 4;  // domains joined by one bridge
  localparam int unsigned MAX_QDEPTH = 8;  // policy request queue depth
  localparam int unsigned MAX_SEG = 4;  // switch segments per switch chain
  localparam int unsigned MAX_CLUSTER = 4;  // clusters (one event bit of the range each)
  localparam int unsigned MAX_ROSC = 4;  // ring-oscillator monitors per DVFS domain
  localparam int unsigned MAX_BUSY = 8;  // utilization (busy) inputs per DVFS domain
  localparam int unsigned MAX_WKUP_CMP = 8;  // wake-up timer comparators

  // ----------------------------------------------------------------------------------------------
  // Named widths
  // ----------------------------------------------------------------------------------------------
  localparam int unsigned PD_IDX_W = 5;  // index of a power domain
  localparam int unsigned CLK_IDX_W = 6;  // index of a gated clock
  localparam int unsigned RST_IDX_W = 5;  // index of a reset domain
  localparam int unsigned PLL_IDX_W = 3;  // index of a PLL
  localparam int unsigned DVFS_IDX_W = 3;  // index of a DVFS domain, or DVFS_NONE
  localparam logic [DVFS_IDX_W-1:0] DVFS_NONE = 3'd7;  // clock outside every DVFS domain
  localparam int unsigned MODE_W = 2;  // arp_mode_e
  localparam int unsigned PSTATE_W = 4;  // P-Channel PSTATE
  localparam int unsigned PACTIVE_W = 4;  // P-Channel PACTIVE, one bit per arp_mode_e
  localparam int unsigned STEP_W = 4;  // arp_step_e
  localparam int unsigned NUM_DLY = 16;  // programmable delays per domain, indexed by arp_step_e
  localparam int unsigned DLY_W = 8;  // one delay, in delay ticks
  localparam int unsigned PRESCALE_W = 8;  // delay tick prescaler
  localparam int unsigned WEIGHT_W = 8;  // inrush weight of one segment
  localparam int unsigned BUDGET_W = 10;  // inrush budget and in-use sum
  localparam int unsigned AGE_W = 8;  // inrush request age threshold
  localparam int unsigned HYST_W = 16;  // domain idle hysteresis
  localparam int unsigned CLK_HYST_W = 8;  // clock idle auto-gating hysteresis
  localparam int unsigned TIMEOUT_W = 16;  // acknowledge timeout
  localparam int unsigned SRC_W = 4;  // clock source select: 0 reference, 1+p PLL p
  localparam int unsigned DIV_W = 4;  // divider ratio minus one (ratio 1 to 16)
  localparam int unsigned STAGE_W = 3;  // reset release stage
  localparam int unsigned NUM_STAGE = 8;
  localparam int unsigned PLL_CFG_W = 8;  // PLL setting code
  localparam int unsigned VCODE_W = 8;  // regulator voltage code
  localparam int unsigned TEMP_W = 10;  // sensor temperature code
  localparam int unsigned OPP_W = 4;  // operating-point index
  localparam int unsigned QLEVEL_W = 4;  // policy queue fill level
  localparam int unsigned DATA_W = 32;  // register data
  localparam int unsigned APB_ADDR_W = 16;  // APB byte address

  // ----------------------------------------------------------------------------------------------
  // Encodings
  // ----------------------------------------------------------------------------------------------
  // Power mode of a domain. The numeric order is the "higher mode" order used for the effective
  // target: ON > FULL_RET > MEM_RET > OFF.
  typedef enum logic [MODE_W-1:0] {
    MODE_OFF      = 2'd0,
    MODE_MEM_RET  = 2'd1,
    MODE_FULL_RET = 2'd2,
    MODE_ON       = 2'd3
  } arp_mode_e;

  // PCSM step names (Tables 1 and 2) and the extra programmable delays. The value indexes the
  // per-domain delay table.
  typedef enum logic [STEP_W-1:0] {
    STEP_NONE          = 4'd0,
    STEP_LGC_ON        = 4'd1,
    STEP_LGC_OFF       = 4'd2,
    STEP_LGC_ON_ONRET  = 4'd3,
    STEP_LGC_ONRET_RET = 4'd4,
    STEP_LGC_RET_ONRET = 4'd5,
    STEP_LGC_ONRET_ON  = 4'd6,
    STEP_RAM_ON        = 4'd7,
    STEP_RAM_OFF       = 4'd8,
    STEP_RAM_ON_ONRET  = 4'd9,
    STEP_RAM_ONRET_RET = 4'd10,
    STEP_RAM_RET_ONRET = 4'd11,
    STEP_RAM_ONRET_ON  = 4'd12,
    STEP_SAVE          = 4'd13,  // retention save strobe width
    STEP_RESTORE       = 4'd14,  // retention restore strobe width
    STEP_ISO           = 4'd15   // isolation settle time, after clamp on and before reset release
  } arp_step_e;

  // P-Channel PSTATE values sent to devices for each domain mode.
  localparam logic [PSTATE_W-1:0] PSTATE_OFF = 4'h0;
  localparam logic [PSTATE_W-1:0] PSTATE_MEM_RET = 4'h2;
  localparam logic [PSTATE_W-1:0] PSTATE_FULL_RET = 4'h5;
  localparam logic [PSTATE_W-1:0] PSTATE_ON = 4'h8;

  // Type of a device slot, from a register (reset value from a parameter).
  typedef enum logic [1:0] {
    SLOT_ABSENT = 2'd0,
    SLOT_PCH    = 2'd1,
    SLOT_QCH    = 2'd2
  } arp_slot_e;

  // Outcome of a policy request. ABORTED: a transition leaving ON cancelled before its first
  // switch step (the devices exited again); the sequencer answers it to a cancel it took.
  localparam int unsigned RESULT_W = 3;

  typedef enum logic [RESULT_W-1:0] {
    RES_NONE    = 3'd0,
    RES_DONE    = 3'd1,
    RES_DENIED  = 3'd2,
    RES_FAULT   = 3'd3,
    RES_ABORTED = 3'd4
  } arp_result_e;

  // What asked for a power domain's transition (the effective target's source when it started),
  // recorded by the trace buffer with the transition's end. Ordered as the effective target's
  // precedence, the highest first: emergency, debug hold, dependency raise, system state, cluster
  // hold, dynamic mode, software.
  localparam int unsigned CAUSE_W = 3;

  typedef enum logic [CAUSE_W-1:0] {
    CAUSE_SW      = 3'd0,  // software request (queue) or fault clear
    CAUSE_DYN     = 3'd1,  // dynamic mode: activity, wake or idle hysteresis
    CAUSE_DEP     = 3'd2,  // raise by the dependency matrix
    CAUSE_SYS     = 3'd3,  // system power-state controller's target
    CAUSE_CLUSTER = 3'd4,  // cluster unit's hold
    CAUSE_DBG     = 3'd5,  // debug power request
    CAUSE_EMERG   = 3'd6   // thermal emergency
  } arp_pd_cause_e;

  // Where an ABORTED transition was cancelled: at the device channel entry, or in the
  // sequencer's ordering stage before the first switch step (PD_STATUS [26:24]).
  localparam int unsigned ABORT_STAGE_W = 3;

  typedef enum logic [ABORT_STAGE_W-1:0] {
    ABORT_NONE     = 3'd0,
    ABORT_DEVCH    = 3'd1,
    ABORT_CLK_STOP = 3'd2,
    ABORT_ISO      = 3'd3,
    ABORT_SAVE     = 3'd4,
    ABORT_RST      = 3'd5
  } arp_abort_stage_e;

  // Cause of a domain fault.
  typedef enum logic [2:0] {
    FLT_NONE   = 3'd0,
    FLT_SW_LGC = 3'd1,  // logic switch segment acknowledge timeout
    FLT_SW_RAM = 3'd2,  // RAM switch segment acknowledge timeout
    FLT_CLK    = 3'd3,  // clock controller acknowledge timeout
    FLT_RST    = 3'd4   // reset controller acknowledge timeout
  } arp_fault_e;

  // State of a power domain's clocks, requested by the sequencer and reported by the clock
  // controller. STOP: QREQn low and every gate closed. OPEN: gates open, QREQn still low (the
  // clock device is held stopped, e.g. in reset). RUN: gates open and QREQn high.
  typedef enum logic [1:0] {
    CLKD_STOP = 2'd0,
    CLKD_OPEN = 2'd1,
    CLKD_RUN  = 2'd2
  } arp_clk_dom_e;

  // Distributor mode of a device channel controller.
  typedef enum logic {
    DIST_EXPANDER  = 1'b0,
    DIST_SEQUENCER = 1'b1
  } arp_dist_e;

  // Reset causes, as recorded in the reset-reason register (one bit each).
  typedef struct packed {
    logic thermal;  // critical thermal trip
    logic sw_sys;   // software system reset
    logic wdog;     // watchdog pin
    logic warm;     // warm-reset pin
    logic por;      // power-on reset
  } arp_rst_cause_t;

  // ----------------------------------------------------------------------------------------------
  // Unit-to-unit interfaces (aon_clk)
  // ----------------------------------------------------------------------------------------------
  // Register block -> policy unit: push into the domain's request queue (valid/ready).
  typedef struct packed {
    logic      valid;
    arp_mode_e mode;
  } arp_pol_push_t;

  // Per-domain configuration from registers.
  typedef struct packed {
    logic                          dyn_en;      // dynamic mode
    arp_mode_e                     floor_mode;  // software floor in dynamic mode
    logic [HYST_W-1:0]             idle_hyst;   // idle hysteresis, aon_clk cycles
    arp_dist_e                     dist_mode;   // device channel distributor mode
    logic                          lat_crit;    // latency-critical inrush class
    logic                          abort_en;    // dynamic mode: abort a cancelled entry
    logic [WEIGHT_W-1:0]           lgc_weight;  // inrush weight of one logic segment
    logic [WEIGHT_W-1:0]           ram_weight;  // inrush weight of one RAM segment
    logic [NUM_DLY-1:0][DLY_W-1:0] dly;         // step delays, indexed by arp_step_e
  } arp_pd_cfg_t;

  // Per-domain status to registers.
  typedef struct packed {
    arp_mode_e           cur_mode;       // settled mode (the old mode while busy)
    arp_mode_e           tgt_mode;       // effective target
    logic                busy;           // a transition is in progress
    logic                fault;          // domain in FAULT
    arp_result_e         last_result;    // result of the last completed request
    logic [QLEVEL_W-1:0] q_level;        // request queue fill level
    logic                clk_idle;       // ON with every clock idle-gated
    arp_step_e           fault_step;     // step that timed out
    arp_fault_e          fault_code;
    logic                raise;          // held ON by the dependency matrix
    logic                parents_ready;
    arp_abort_stage_e    abort_stage;    // stage of the last ABORTED result (kept until the next)
    arp_pd_cause_e       cause;          // source of the effective target at the last start
  } arp_pd_sts_t;

  // Policy unit -> register/interrupt block: single-cycle event pulses.
  typedef struct packed {
    logic done;       // a request completed (result DONE)
    logic denied;     // a request completed as DENIED
    logic fault;      // the domain entered FAULT
    logic wake;       // an enabled wake event arrived
    logic fclr_done;  // a fault clear completed: the domain left FAULT at OFF
    logic fclr_fail;  // a fault clear was abandoned: an acknowledge timeout, FAULT kept
    logic aborted;    // a transition completed as ABORTED
  } arp_pd_evt_t;

  // Policy unit <-> device channel controller. mode == MODE_ON: exit (QREQn high, PSTATE ON);
  // mode below ON: entry into that mode (QREQn low, PSTATE of the mode).
  typedef struct packed {
    logic      req;
    arp_mode_e mode;
  } arp_devch_req_t;

  typedef struct packed {
    logic ack;
    logic denied;  // valid with ack: a slot denied, every accepted slot has been backed out
  } arp_devch_rsp_t;

  // Policy unit <-> switch sequencer. The sequencer keeps the domain's hardware mode. cancel:
  // level, only with req in a down leg; taken in the ordering stages before the first switch
  // step (answered ABORTED with mode ON), ignored from the first switch step on.
  typedef struct packed {
    logic      req;
    arp_mode_e mode;    // requested mode
    logic      cancel;  // cancel the down leg before its first switch step
  } arp_seq_req_t;

  typedef struct packed {
    logic             ack;
    arp_result_e      result;       // valid with ack: DONE, DENIED (clock deny), FAULT, ABORTED
    arp_mode_e        mode;         // hardware mode (updated when a sequence completes)
    logic             fault;        // level: domain in FAULT until cleared
    arp_step_e        fault_step;
    arp_fault_e       fault_code;
    logic             clr_fail;     // pulse: a fault clear was abandoned (FAULT re-entered)
    arp_abort_stage_e abort_stage;  // with ABORTED: the stage the cancel was taken in
  } arp_seq_rsp_t;

  // Ordering stages of the switch sequencer (arp_pd_seq and its control and wait modules).
  typedef enum logic [3:0] {
    PH_IDLE,      // no transition; answers requests
    PH_CLK_STOP,  // down: clocks to CLKD_STOP (or a deny)
    PH_CLK_BACK,  // down, denied or cancelled: clocks back to CLKD_RUN
    PH_ISO,       // down: isolation on (one cycle)
    PH_ISO_DLY,   // down: STEP_ISO delay
    PH_SAVE,      // down to FULL_RET: retention save strobe
    PH_RST_ON,    // down: reset asserted, waiting for the acknowledge
    PH_STEP,      // the step engine runs the leg's steps and their delays
    PH_CLK_OPEN,  // up, or a cancel's undo: clocks to CLKD_OPEN (reset held after an assertion)
    PH_RESTORE,   // up from FULL_RET, or an undo after a save and reset: retention restore
    PH_RST_OFF,   // up, or a cancel's undo: reset released, waiting for the acknowledge low
    PH_EXIT,      // up: clocks to CLKD_RUN; STEP_ISO delay, then isolation off (and the answer);
                  // a cancel's undo: STEP_ISO delay, then isolation off
    PH_RUN_WAIT,  // up, answered: waiting for the clocks to reach CLKD_RUN (then mode ON)
    PH_FAULT,     // acknowledge timeout: outputs held until fault clear
    PH_CLR_CLK,   // fault clear with the clocks not stopped: CLKD_STOP first, switches held;
                  // a timeout returns to PH_FAULT (the switches are never dropped under clocks)
    PH_CLR        // fault clear: driving to OFF, waiting for every segment acknowledge low
  } arp_seq_ph_e;

  // Switch sequencer -> inrush arbiter, per domain. req: level, high while the domain waits for
  // a grant of one segment's weight (kind by ram). The arbiter answers with gnt_o, a registered
  // one-cycle pulse; req falls in the cycle after the pulse. The weight is held from the grant
  // until rel, a one-cycle pulse when the segment's acknowledge is seen. A domain holds at most one
  // grant; rel of one segment and req of the next may be high in the same cycle.
  typedef struct packed {
    logic req;
    logic ram;  // 0: logic segment weight, 1: RAM segment weight
    logic rel;  // release the weight held by this domain
  } arp_arb_req_t;

  // Switch sequencer <-> clock controller, per power domain (state match: the response state
  // equals the request state when the domain's clocks have reached it).
  typedef struct packed {arp_clk_dom_e state;} arp_clk_dom_req_t;

  typedef struct packed {
    arp_clk_dom_e state;   // state every clock of the domain has reached
    logic         denied;  // a clock device denied a RUN -> STOP request; state stays RUN
    logic         idle;    // domain in RUN with every clock idle-gated
  } arp_clk_dom_rsp_t;

  // Per-clock configuration from registers (used for clocks outside any DVFS domain).
  typedef struct packed {
    logic [CLK_HYST_W-1:0] hyst;         // idle hysteresis, aon_clk cycles
    logic                  autogate_en;  // idle auto-gating on QACTIVE low
    logic [DIV_W-1:0]      div_m1;       // divider ratio minus one
    logic [SRC_W-1:0]      src;          // 0 reference clock, 1 + p PLL p
  } arp_clk_cfg_t;

  typedef struct packed {
    logic             gate_open;  // gate enable in the output domain, as seen in aon
    logic             qreqn;      // QREQn driven to the clock's device
    logic             cfg_busy;   // source or divider change in flight
    logic [SRC_W-1:0] src;        // source in use
    logic [DIV_W-1:0] div_m1;     // ratio in use
  } arp_clk_sts_t;

  // Clock controller (aon) <-> clock generator (aon side of its crossings).
  typedef struct packed {
    logic             gate_arm;   // close the gate once QACCEPTn is low; open it when low
    logic             cfg_valid;  // source/divider change, valid/ready
    logic [SRC_W-1:0] src;
    logic [DIV_W-1:0] div_m1;
    logic             force_rel;  // force the release of a stopped old source (after timeout)
  } arp_clkgen_ctl_t;

  typedef struct packed {
    logic cfg_ready;  // ready for a change; a change is done when ready returns
    logic gate_open;  // synchronized gate enable
    logic sw_busy;    // a change waiting for source edges (switch, ratio, park)
  } arp_clkgen_sts_t;

  // Per reset domain configuration from registers.
  typedef struct packed {
    logic               sw_assert;  // software per-domain reset (level)
    logic [STAGE_W-1:0] stage;      // release stage
  } arp_rst_cfg_t;

  // Dependency row write (checked): replace child's parent set.
  typedef struct packed {
    logic                valid;
    logic [PD_IDX_W-1:0] child;
    logic [MAX_PD-1:0]   parents;
  } arp_dep_wr_t;

  typedef struct packed {
    logic done;   // single-cycle: the write was checked
    logic error;  // with done: refused (cycle), table unchanged
  } arp_dep_rsp_t;

  // Emergency request from the thermal manager to every policy unit (level, aon_clk). While off
  // is high for a domain its effective target is OFF, above its queue, dynamic mode and any raise
  // from the dependency matrix (a parent still waits for its children); a denied attempt is
  // reported as usual and retried retry_ival aon_clk cycles later: the OFF target is never dropped.
  typedef struct packed {
    logic [MAX_PD-1:0]    off;         // domain d: emergency OFF request
    logic [TIMEOUT_W-1:0] retry_ival;  // cycles between a deny and the next attempt
    logic                 frozen;      // tripped: no policy unit starts a transition
  } arp_emg_pd_t;

  // Device channel handshake timeout: one-cycle pulse per slot (external slots, then bridge
  // slots) when a handshake has been waiting for its response for the programmed time.
  localparam int unsigned DEVCH_TO_W = MAX_SLOT + MAX_BRIDGE;

  // ----------------------------------------------------------------------------------------------
  // Cluster idle unit
  // ----------------------------------------------------------------------------------------------
  localparam int unsigned CL_HYST_W = 24;  // residency hysteresis, aon_clk cycles
  localparam int unsigned CL_CNT_W = 16;  // cluster-down entry and abort counts (saturating)

  // State of one cluster (CL_STATUS [1:0]).
  typedef enum logic [1:0] {
    CL_ST_IDLE  = 2'd0,  // disabled, or a configuration error
    CL_ST_RUN   = 2'd1,  // some member is not down
    CL_ST_COUNT = 2'd2,  // every member down, residency hysteresis counting
    CL_ST_HOLD  = 2'd3   // the cluster domain's own target lowered to the idle mode
  } arp_cl_state_e;

  // Configuration of one cluster (CL_CTRL, CL_MEMBERS, CL_HYST).
  typedef struct packed {
    logic                 enable;
    arp_mode_e            idle_mode;  // 3 (ON) is a configuration error
    logic [PD_IDX_W-1:0]  dom;        // cluster domain
    logic [MAX_PD-1:0]    members;    // member set, bit per domain
    logic [CL_HYST_W-1:0] hyst;       // residency hysteresis (0 acts as 1)
  } arp_cl_cfg_t;

  // Causes of a configuration error (CL_STATUS [12:8]).
  typedef struct packed {
    logic shared;     // another enabled cluster names the same cluster domain
    logic not_child;  // a member is not a dependency child of the cluster domain
    logic count;      // member set empty or above the configured maximum
    logic mode;       // idle mode ON
    logic dom;        // cluster domain out of range or in its own member set
  } arp_cl_err_t;

  typedef struct packed {
    arp_cl_state_e     state;
    logic              members_down;  // every member down
    logic              cluster_down;  // cluster domain settled below ON
    logic              cfg_err;
    arp_cl_err_t       cause;
    logic [MAX_PD-1:0] mdown;         // member d down
  } arp_cl_sts_t;

  // One-cycle events of one cluster (CL_EVT).
  typedef struct packed {
    logic cfg_err;  // the configuration error was raised
    logic aborted;  // a transition of the cluster domain ended ABORTED
    logic down;     // the cluster domain's settled mode left ON
  } arp_cl_evt_t;

  // ----------------------------------------------------------------------------------------------
  // PLL manager
  // ----------------------------------------------------------------------------------------------
  // State of one PLL, as reported in PLL_STATUS.
  typedef enum logic [2:0] {
    PLL_ST_OFF      = 3'd0,  // enable low, clocks of the PLL on the reference clock
    PLL_ST_FB_ENTER = 3'd1,  // moving the PLL's clocks to the reference clock
    PLL_ST_OFF_WAIT = 3'd2,  // enable low for the minimum off time (new setting driven)
    PLL_ST_LOCKWAIT = 3'd3,  // enable high, waiting for lock (timeout, retries)
    PLL_ST_FB_EXIT  = 3'd4,  // locked, moving the clocks back onto the PLL
    PLL_ST_LOCKED   = 3'd5,  // locked and monitored for lock loss
    PLL_ST_ERROR    = 3'd6   // lock never came after every retry: enable low, clocks on reference
  } arp_pll_st_e;

  // Shared PLL timing configuration (PLL_TIMING).
  typedef struct packed {
    logic [3:0]           loss_filter;   // consecutive cycles of lock low that make a loss (0 as 1)
    logic [3:0]           retries;       // lock attempts after the first before ERROR
    logic [7:0]           min_off;       // aon_clk cycles with enable low before a re-enable
    logic [TIMEOUT_W-1:0] lock_timeout;  // aon_clk cycles of lock wait per attempt; 0: none
  } arp_pll_timing_t;

  // Software request of one PLL (PLL_CTRL; valid is a one-cycle pulse on each write).
  typedef struct packed {
    logic                 valid;
    logic                 enable;
    logic [PLL_CFG_W-1:0] cfg;
  } arp_pll_sw_req_t;

  // DVFS controller -> PLL manager: relock at a new setting (four-phase).
  typedef struct packed {
    logic                 req;
    logic [PLL_CFG_W-1:0] cfg;
  } arp_pll_cfg_req_t;

  typedef struct packed {
    logic ack;
    logic ok;   // valid with ack: locked at the setting (or stored while the PLL is off)
  } arp_pll_cfg_rsp_t;

  // Status of one PLL (PLL_STATUS).
  typedef struct packed {
    logic [7:0]           loss_cnt;  // saturating lock-loss count
    logic [PLL_CFG_W-1:0] cfg;       // setting in use (pll_cfg_o)
    logic                 pending;   // a software or DVFS request waits
    logic                 error;     // lock timeout after every retry
    logic                 fallback;  // the PLL's clocks are held on the reference clock
    logic                 locked;    // synchronized lock
    arp_pll_st_e          state;
  } arp_pll_sts_t;

  // One-cycle events of one PLL.
  typedef struct packed {
    logic lock_err;  // entered ERROR
    logic loss;      // lock loss detected
    logic locked;    // reached LOCKED (clocks back on the PLL)
  } arp_pll_evt_t;

  // ----------------------------------------------------------------------------------------------
  // DVFS controller
  // ----------------------------------------------------------------------------------------------
  // One operating point (OPP_i register).
  typedef struct packed {
    logic [DIV_W-1:0]     div_m1;   // divider ratio minus one of every clock of the domain
    logic [PLL_CFG_W-1:0] pll_cfg;  // setting of the domain's PLL
    logic [VCODE_W-1:0]   vcode;    // regulator voltage code
  } arp_opp_t;

  // Regulator timing of one DVFS domain (DVFS_TIMING).
  typedef struct packed {
    logic [15:0] timeout;  // aon_clk cycles from request to acknowledge (each phase); 0: none
    logic [15:0] settle;   // aon_clk cycles after the acknowledge before the next step
  } arp_dvfs_timing_t;

  // Step in progress of a DVFS domain, as reported in DVFS_STATUS.
  typedef enum logic [2:0] {
    DVFS_ST_IDLE    = 3'd0,
    DVFS_ST_VREG    = 3'd1,  // regulator handshake (request, acknowledge, release)
    DVFS_ST_SETTLE  = 3'd2,  // settle time after the acknowledge
    DVFS_ST_PLL     = 3'd3,  // PLL relock at a new setting through the PLL manager
    DVFS_ST_DIV     = 3'd4,  // divider change through the clock controller
    DVFS_ST_FAULT   = 3'd5,  // regulator timeout, waiting for software clear
    DVFS_ST_RECOVER = 3'd6   // after a clear: release the regulator, re-apply the current point
  } arp_dvfs_st_e;

  typedef struct packed {
    logic             throttle;   // the droop throttle's hold is high (DVFS_STATUS [24])
    logic             avs;        // the step in flight is an AVS step (code of the point in use)
    arp_dvfs_st_e     state;
    logic             emergency;  // forced to the lowest point by the thermal manager
    logic             capped;     // effective target below the requested index
    logic             fault;
    logic             busy;       // a step is in progress
    logic [OPP_W-1:0] req_opp;    // last requested index
    logic [OPP_W-1:0] tgt_opp;    // effective target: min(requested, cap), 0 in an emergency
    logic [OPP_W-1:0] volt_opp;   // point whose voltage code was last acknowledged
    logic [OPP_W-1:0] freq_opp;   // point whose PLL setting and ratio are in use
  } arp_dvfs_sts_t;

  typedef struct packed {
    logic fault;  // regulator timeout
    logic done;   // reached the effective target (voltage and frequency)
  } arp_dvfs_evt_t;

  // Droop throttle (one unit per DVFS domain)
  localparam int unsigned DROOP_HOLD_W = 16;  // hold after the input falls, aon_clk cycles

  typedef struct packed {
    logic [DROOP_HOLD_W-1:0] hold;  // DVFS_DROOP [31:16]
    logic                    en;    // DVFS_DROOP [0]
  } arp_droop_cfg_t;

  // ----------------------------------------------------------------------------------------------
  // Adaptive voltage scaling (one unit per DVFS domain)
  // ----------------------------------------------------------------------------------------------
  localparam int unsigned ROSC_CNT_W = 16;  // ring-oscillator monitor count
  localparam int unsigned AVS_OFS_W = 9;  // learned offset, two's complement (-256 to 255)
  localparam int unsigned AVS_PERIOD_W = 16;  // period between rounds, units of 16 cycles
  localparam int unsigned AVS_PERIOD_UNIT_W = 4;  // log2 of the period unit
  localparam int unsigned AVS_STEP_W = 2;  // up step field of AVS_CTRL (1, 2 or 4 codes)

  typedef logic [AVS_OFS_W-1:0] arp_avs_ofs_t;  // learned offset of one operating point

  // AVS fields of one operating point (AVS_TGT_i, AVS_VLIM_i).
  typedef struct packed {
    logic [ROSC_CNT_W-1:0] band;    // counts above the target that need no step
    logic [ROSC_CNT_W-1:0] target;  // lowest count the point needs
    logic [VCODE_W-1:0]    vmax;    // highest effective code
    logic [VCODE_W-1:0]    vmin;    // lowest effective code
  } arp_avs_ent_t;

  // Loop timing (AVS_TIMING).
  typedef struct packed {
    logic [TIMEOUT_W-1:0]    timeout;  // cycles a monitor may take to acknowledge; 0: none
    logic [AVS_PERIOD_W-1:0] period;   // units of 16 cycles between rounds; 0 counts as 1
  } arp_avs_timing_t;

  // Loop state (AVS_STATUS [2:0]).
  typedef enum logic [2:0] {
    AVS_ST_OFF     = 3'd0,  // disabled
    AVS_ST_SUSP    = 3'd1,  // enabled, the domain not settled
    AVS_ST_WAIT    = 3'd2,  // period count running
    AVS_ST_MEASURE = 3'd3,  // monitor handshakes of a round
    AVS_ST_DECIDE  = 3'd4,  // lowest count against the entry's target and band
    AVS_ST_ADJUST  = 3'd5,  // code change through the DVFS controller
    AVS_ST_STOPPED = 3'd6   // enabled, no monitor takes part (each disabled or failed)
  } arp_avs_st_e;

  // Status (AVS_STATUS).
  typedef struct packed {
    logic [ROSC_CNT_W-1:0] low_cnt;  // lowest count of the last decision's round
    logic [VCODE_W-1:0]    code;     // effective code of that entry after the decision
    logic [OPP_W-1:0]      entry;    // entry (operating point) of the last decision
    logic                  rsvd;
    arp_avs_st_e           state;
  } arp_avs_sts_t;

  // Last measurement of one monitor (AVS_CNT_m).
  typedef struct packed {
    logic                  failed;  // timed out: left out of rounds until software enables it
    logic                  tout;    // the last measurement timed out
    logic                  valid;   // the last measurement was captured
    logic [ROSC_CNT_W-1:0] cnt;
  } arp_avs_cnt_t;

  // One-cycle events (AVS_EVT).
  typedef struct packed {
    logic none;     // the loop entered STOPPED: no monitor takes part
    logic bound;    // a step brought the effective code onto vmin or vmax
    logic timeout;  // a monitor did not acknowledge within the timeout
    logic limit;    // a round below target at vmax
  } arp_avs_evt_t;

  // Offset write of the loop into its register file (one-cycle pulse).
  typedef struct packed {
    logic                 valid;
    logic [OPP_W-1:0]     idx;
    logic [AVS_OFS_W-1:0] ofs;
  } arp_avs_ofs_wr_t;

  // ----------------------------------------------------------------------------------------------
  // DVFS governor (one per DVFS domain)
  // ----------------------------------------------------------------------------------------------
  localparam int unsigned GOV_WEXP_W = 4;  // window exponent field: w = GOV_WIN_MIN + field
  localparam int unsigned GOV_WIN_MIN = 8;  // log2 of the shortest window
  localparam int unsigned GOV_UTIL_W = 9;  // utilization, 0 to 256 (256: every input busy)
  localparam int unsigned GOV_RUN_W = 8;  // consecutive-window counts
  localparam int unsigned GOV_DEC_W = 16;  // decision counts
  localparam int unsigned GOV_BUSY_W = 27;  // busy count: MAX_BUSY x 2^(GOV_WIN_MIN + 15)

  // Configuration (GOV_CTRL, GOV_THR, GOV_HYST, GOV_PTS).
  typedef struct packed {
    logic [OPP_W-1:0]      up_pt;     // jump mode target
    logic [OPP_W-1:0]      max_pt;    // highest point requested
    logic [OPP_W-1:0]      min_pt;    // lowest point requested
    logic [GOV_RUN_W-1:0]  down_n;    // windows below the down threshold per decision (0 as 1)
    logic [GOV_RUN_W-1:0]  up_n;      // windows above the up threshold per decision (0 as 1)
    logic [GOV_UTIL_W-1:0] down_thr;
    logic [GOV_UTIL_W-1:0] up_thr;
    logic [GOV_WEXP_W-1:0] wexp;      // window of 2^(GOV_WIN_MIN + wexp) cycles
    logic                  jump;      // up decisions go to up_pt
    logic                  sel;       // the governor drives the requested index
    logic                  en;        // windows and utilization
  } arp_gov_cfg_t;

  // Status (GOV_STATUS).
  typedef struct packed {
    logic [GOV_RUN_W-1:0]  down_run;
    logic [GOV_RUN_W-1:0]  up_run;
    logic [OPP_W-1:0]      last_pt;   // point of the last request
    logic                  rsvd;
    logic                  hold;      // the controller was in FAULT at the last window's end
    logic                  valid;     // a window ended since the restart
    logic [GOV_UTIL_W-1:0] util;      // utilization of the last window
  } arp_gov_sts_t;

  // ----------------------------------------------------------------------------------------------
  // Thermal manager
  // ----------------------------------------------------------------------------------------------
  // Temperature level of a sensor; the numeric order is the severity order.
  typedef enum logic [1:0] {
    TLVL_NORMAL = 2'd0,
    TLVL_WARM   = 2'd1,
    TLVL_HOT    = 2'd2,
    TLVL_CRIT   = 2'd3
  } arp_tlevel_e;

  // Thresholds of one sensor (TS_THR, TS_CRIT, TS_HYST). A level is entered when the average
  // reaches its threshold and left when the average falls below threshold minus band.
  typedef struct packed {
    logic [7:0]        crit_band;
    logic [7:0]        hot_band;
    logic [7:0]        warm_band;
    logic [TEMP_W-1:0] crit;
    logic [TEMP_W-1:0] hot;
    logic [TEMP_W-1:0] warm;
  } arp_ts_thr_t;

  // Status of one sensor (TS_STATUS).
  typedef struct packed {
    logic              valid;   // an average completed since the sensor was enabled
    logic              failed;  // a sample timed out (treated as hot) until the sensor is disabled
    arp_tlevel_e       level;   // level of the last average
    logic [TEMP_W-1:0] avg;     // last average
  } arp_ts_sts_t;

  // One-cycle events of one sensor.
  typedef struct packed {
    logic failed;
    logic crit;
    logic hot_leave;
    logic hot_enter;
    logic warm_leave;
    logic warm_enter;
  } arp_ts_evt_t;

  // Step of the emergency sequence.
  typedef enum logic [1:0] {
    EMG_IDLE    = 2'd0,
    EMG_DVFS    = 2'd1,  // every DVFS domain to its lowest point
    EMG_PD_OFF  = 2'd2,  // masked power domains OFF
    EMG_TRIPPED = 2'd3   // thermtrip_o high until power-on reset
  } arp_emg_step_e;

  // Thermal manager <-> its register file (fields in the register layout, low bits first).
  localparam int unsigned AVG_K_W = 3;  // averaging exponent: 2^k samples, k 0 to 7
  localparam int unsigned TS_PERIOD_W = 16;  // sample period, aon_clk cycles
  localparam int unsigned TRIP_TO_W = 16;  // trip timeout, units of 16 aon_clk cycles

  // Sampling timing shared by every sensor (TH_PERIOD).
  typedef struct packed {
    logic [TIMEOUT_W-1:0]   timeout;  // cycles a request waits for its acknowledge; 0: none
    logic [TS_PERIOD_W-1:0] period;   // cycles between request starts; 0: back to back
  } arp_ts_timing_t;

  // Emergency timing (TH_EMG_TIMING).
  typedef struct packed {
    logic [TIMEOUT_W-1:0] retry_ival;    // cycles between a deny and the next OFF attempt
    logic [TRIP_TO_W-1:0] trip_timeout;  // 16-cycle units from the start to the trip; 0: none
  } arp_emg_timing_t;

  // Caps of one DVFS domain (one byte of TH_CAP).
  typedef struct packed {
    logic [OPP_W-1:0] hot;   // highest OPP while a mapped sensor is hot, critical or failed
    logic [OPP_W-1:0] warm;  // highest OPP while the worst mapped sensor is warm
  } arp_th_cap_t;

  // Emergency status (TH_STATUS [11:8]).
  typedef struct packed {
    logic          by_trig;     // started by a TH_TRIG write
    logic          by_timeout;  // step 3 entered by the trip timeout
    arp_emg_step_e step;
  } arp_emg_sts_t;

  // Emergency one-cycle events (TH_EVT1 [19:16]).
  typedef struct packed {
    logic trip;      // step 3 entered: thermtrip_o high
    logic pd_off;    // every masked domain settled OFF
    logic dvfs_low;  // every DVFS domain at its lowest point (or in FAULT)
    logic started;   // sequence started: emerg high
  } arp_emg_evt_t;

  // ----------------------------------------------------------------------------------------------
  // Energy counters and budget throttling
  // ----------------------------------------------------------------------------------------------
  localparam int unsigned EN_W_W = 16;  // weight of one state class, energy units per cycle
  localparam int unsigned EN_PF_W = 16;  // power factor of an operating point
  localparam int unsigned EN_PF_FRAC = 8;  // fraction bits of a power factor (0x0100 is 1.0)
  localparam int unsigned EN_PW_W = 24;  // present (scaled) weight: EN_W_W + EN_PF_W - EN_PF_FRAC
  localparam int unsigned EN_CNT_W = 48;  // energy counter
  localparam int unsigned EN_HALF_W = 24;  // each half of the split counter
  localparam int unsigned EN_CLS_W = 3;  // arp_en_cls_e
  localparam int unsigned EN_WIN_W = 5;  // window exponent field
  localparam int unsigned EN_WIN_MIN = 4;  // window exponent clamp
  localparam int unsigned EN_WIN_MAX = 24;
  localparam int unsigned EN_BUD_W = 32;  // budget and release level, average weight per cycle
  localparam int unsigned EN_NREL_W = 4;  // release windows and release count
  localparam int unsigned EN_SUM_W = 29;  // group sum of one cycle (up to 32 present weights)
  localparam int unsigned EN_WE_W = 53;  // window energy: EN_SUM_W + EN_WIN_MAX
  localparam int unsigned EN_CMP_W = 56;  // budget or release level shifted by the window exponent

  // State class of a power domain for its weight.
  typedef enum logic [EN_CLS_W-1:0] {
    EN_CLS_OFF      = 3'd0,
    EN_CLS_MEM_RET  = 3'd1,
    EN_CLS_FULL_RET = 3'd2,
    EN_CLS_ON_RUN   = 3'd3,  // ON, some clock running
    EN_CLS_ON_IDLE  = 3'd4   // ON with every clock idle-gated
  } arp_en_cls_e;

  // Weights of one power domain (EN_W_ON, EN_W_RET, EN_W_OFF).
  typedef struct packed {
    logic [EN_W_W-1:0] off;
    logic [EN_W_W-1:0] full_ret;
    logic [EN_W_W-1:0] mem_ret;
    logic [EN_W_W-1:0] on_idle;
    logic [EN_W_W-1:0] on_run;
  } arp_en_w_t;

  // Split energy counter of one domain: value = (hi + carry) * 2^EN_HALF_W + lo, saturated when
  // sat is set or hi is all ones with carry set (see arp_en_cnt_val).
  typedef struct packed {
    logic                 sat;
    logic                 carry;
    logic [EN_HALF_W-1:0] hi;
    logic [EN_HALF_W-1:0] lo;
  } arp_en_cnt_t;

  // Budget throttle configuration of one DVFS domain (EB_CTRL, EB_GROUP, EB_BUDGET, EB_RELEASE).
  typedef struct packed {
    logic [MAX_PD-1:0]    group;      // power domains of the budget group
    logic [EN_BUD_W-1:0]  budget;     // average weight per cycle above which the cap drops
    logic [EN_BUD_W-1:0]  rel_lvl;    // average weight per cycle below which the cap may rise
    logic [EN_NREL_W-1:0] nrel;       // consecutive windows below the release level (0 as 1)
    logic [OPP_W-1:0]     floor_opp;  // lowest throttle cap
    logic [EN_WIN_W-1:0]  win;        // window exponent (clamped to EN_WIN_MIN .. EN_WIN_MAX)
    logic                 en;
  } arp_en_bud_cfg_t;

  // Budget throttle status of one DVFS domain (EB_STATUS, EB_LAST).
  typedef struct packed {
    logic [EN_WE_W-1:0]   last;   // window energy of the last window
    logic                 under;  // last decision: below the release level
    logic                 over;   // last decision: above the budget
    logic [EN_NREL_W-1:0] rcnt;   // release count
    logic [OPP_W-1:0]     cap;    // throttle cap
  } arp_en_bud_sts_t;

  // Events of one decision (valid in the decision cycle).
  typedef struct packed {
    logic raised;    // the cap rose one point
    logic at_floor;  // above the budget with the cap at the floor
    logic lowered;   // the cap dropped one point
  } arp_en_bud_evt_t;

  // State class from a domain's settled mode and clock-gated idle bit.
  function automatic arp_en_cls_e arp_en_cls(arp_mode_e mode, logic clk_idle);
    unique case (mode)
      MODE_MEM_RET:  return EN_CLS_MEM_RET;
      MODE_FULL_RET: return EN_CLS_FULL_RET;
      MODE_ON:       return clk_idle ? EN_CLS_ON_IDLE : EN_CLS_ON_RUN;
      default:       return EN_CLS_OFF;
    endcase
  endfunction

  // Saturation flag and value of a split counter: {saturated, 48-bit value}.
  function automatic logic [EN_CNT_W:0] arp_en_cnt_val(arp_en_cnt_t c);
    logic sat;
    sat = c.sat || (c.carry && (&c.hi));
    if (sat) return {1'b1, {EN_CNT_W{1'b1}}};
    return {1'b0, c.hi + EN_HALF_W'(c.carry), c.lo};
  endfunction

  // ----------------------------------------------------------------------------------------------
  // System power-state controller (release after the next)
  // ----------------------------------------------------------------------------------------------
  localparam int unsigned MAX_SYS_ROW = 8;  // rows of the system state table
  localparam int unsigned SYS_ROW_W = 3;  // index of a row
  localparam int unsigned SYS_CNT_W = 16;  // sleep and partial entry counts (saturating)

  // System target of one policy unit: while valid, the domain's own target is mode. load is a
  // one-cycle pulse in the cycle a move gives the domain its target (valid set by a load); it
  // clears the policy unit's drop left by an earlier move.
  typedef struct packed {
    logic      valid;
    arp_mode_e mode;
    logic      load;
  } arp_sys_tgt_t;

  // Wake causes (SYS_STATUS [20:16]), a bit each
  localparam int unsigned SYS_CAUSE_WAKE = 0;  // an enabled wake input
  localparam int unsigned SYS_CAUSE_TMR = 1;  // an enabled wake-up timer comparator match
  localparam int unsigned SYS_CAUSE_IRQ = 2;  // an enabled interrupt line
  localparam int unsigned SYS_CAUSE_REQ = 3;  // the sleep request fell early
  localparam int unsigned SYS_CAUSE_PART = 4;  // the return after a partial entry
  localparam int unsigned SYS_CAUSE_W = 5;

  // Configuration (SYS_CTRL, SYS_WAKE_EN, SYS_WAKE_SRC).
  typedef struct packed {
    logic                    sleep_en;      // the sleep handshake is served
    logic                    partial_back;  // a partial entry returns to the wake row at once
    logic [SYS_ROW_W-1:0]    sleep_row;     // row entered on a sleep request
    logic [MAX_WAKE-1:0]     wake_en;       // wake inputs that wake the system
    logic [MAX_WKUP_CMP-1:0] tmr_en;        // timer comparators that wake the system
    logic                    irq_s_en;      // the secure interrupt line wakes the system
    logic                    irq_ns_en;     // the non-secure interrupt line wakes the system
  } arp_sys_cfg_t;

  // One row of the table (SYS_ROW_MASK, SYS_ROW_CFG, SYS_ROW_OPP, SYS_ROW_MODE0/1).
  typedef struct packed {
    logic [MAX_PD-1:0]              mask;       // power domains that take part
    arp_mode_e [MAX_PD-1:0]         mode;       // their target modes
    logic [SYS_ROW_W-1:0]           wake_row;   // row to wake to
    logic [MAX_DVFS-1:0]            dvfs_mask;  // DVFS domains that take part
    logic [MAX_DVFS-1:0][OPP_W-1:0] opp;        // their operating points
  } arp_sys_row_t;

  // SYS_CMD, one-cycle valid.
  typedef struct packed {
    logic                 valid;
    logic [SYS_ROW_W-1:0] row;
    logic                 hold;   // keep the domains at the row's modes after the move
    logic                 rel;    // release every held domain (row and hold ignored)
  } arp_sys_cmd_t;

  // Status (SYS_STATUS, SYS_PARTIAL, SYS_COUNT).
  typedef struct packed {
    logic [SYS_ROW_W-1:0]   cur_row;    // row of the last completed move
    logic [SYS_ROW_W-1:0]   tgt_row;    // row of the move in progress or the last move
    logic                   entry;      // software move or sleep entry in progress
    logic                   exit;       // sleep exit or return in progress
    logic                   sleep;      // the sleep acknowledge
    logic                   hold;       // a domain has the system target
    logic                   req;        // synchronized sleep request
    logic [SYS_CAUSE_W-1:0] cause;      // wake cause
    logic [MAX_PD-1:0]      partial;    // domains that left a move
    logic [SYS_CNT_W-1:0]   sleep_cnt;  // sleep entries
    logic [SYS_CNT_W-1:0]   part_cnt;   // partial entries
  } arp_sys_sts_t;

  // One-cycle events (SYS_EVT bits).
  typedef struct packed {
    logic cmd_err;    // a command was refused
    logic partial;    // a move ended with a domain that left it
    logic wake_done;  // a sleep exit completed
    logic move_done;  // a software move completed
  } arp_sys_evt_t;

  // ----------------------------------------------------------------------------------------------
  // Unit register files behind the register block (PLL, DVFS and thermal ranges)
  // ----------------------------------------------------------------------------------------------
  // Access of one unit range, from the register block's execute stage: wr and rd are one-cycle
  // strobes; addr is the byte offset inside the range. The access class was checked in apb_clk,
  // so a unit register file sees only writes to its RW, W1C and CMD registers and reads of
  // mapped addresses.
  localparam int unsigned SUB_ADDR_W = 10;  // 1 KiB per unit range

  typedef struct packed {
    logic                  wr;
    logic                  rd;
    logic [SUB_ADDR_W-1:0] addr;
    logic [3:0]            strb;
    logic [DATA_W-1:0]     wdata;
  } arp_sub_req_t;

  // rdata: registered, valid in the cycle after rd and held until the next rd. evt: one-cycle
  // pulses of the range's interrupt sources: bit i the event of instance i for a range whose
  // source has instances (PLL p, DVFS domain k), else one bit per secure-only source (the
  // register section lists them).
  localparam int unsigned SUB_EVT_W = MAX_PD;  // the debug range has an instance per domain

  typedef struct packed {
    logic [DATA_W-1:0]    rdata;
    logic [SUB_EVT_W-1:0] evt;
  } arp_sub_rsp_t;

  // ----------------------------------------------------------------------------------------------
  // Wake-up timer
  // ----------------------------------------------------------------------------------------------
  localparam int unsigned WKUP_TS_W = 64;  // timestamp and comparator value
  localparam int unsigned WKUP_HALF_W = 32;  // each half of the split timestamp
  localparam int unsigned WKUP_IVAL_W = 32;  // interval of a periodic comparator

  // Registers of one comparator (WK_CTRL_j, WK_VAL_LO_j / HI_j, WK_IVAL_j, WK_MASK_j) and its
  // attribute (SEC_WKUP_NS bit j).
  typedef struct packed {
    logic                   ns;        // non-secure: its mask wakes non-secure domains only
    logic [MAX_PD-1:0]      mask;      // power domains woken at a match
    logic [WKUP_IVAL_W-1:0] ival;      // interval (0 acts as 1)
    logic [WKUP_TS_W-1:0]   val;       // value compared with the timestamp
    logic                   periodic;
    logic                   en;
  } arp_wkup_cfg_t;

  // Hardware update of one comparator's registers in this cycle (a hit).
  typedef struct packed {
    logic                 en_clr;  // one-shot match: the enable clears
    logic                 adv;     // periodic match: the value becomes val
    logic [WKUP_TS_W-1:0] val;     // the advanced value
  } arp_wkup_upd_t;

  // ----------------------------------------------------------------------------------------------
  // Clock frequency monitors (one per PLL and one for the reference clock)
  // ----------------------------------------------------------------------------------------------
  localparam int unsigned CM_CNT_W = 20;  // edge count and limits (CM_STATUS, CM_LOW, CM_HIGH)
  localparam int unsigned CM_WIN_W = 16;  // window length, aon_clk cycles (CM_WIN)
  localparam int unsigned CM_RUN_W = 4;  // consecutive out-of-range windows (CM_CTRL.RUN)
  localparam int unsigned CM_TAG_W = 2;  // tag of a sample request and its answer
  localparam int unsigned CM_WIN_MIN = 32;  // shortest window: a smaller CM_WIN acts as this
  localparam int unsigned CM_NUM_MAX = MAX_PLL + 1;  // monitors: every PLL and the reference

  // Configuration of one monitor (CM_CTRL, CM_WIN, CM_LOW, CM_HIGH).
  typedef struct packed {
    logic                en;     // monitor enabled
    logic                fb_en;  // a fault is a lock loss of the PLL (PLL monitors only)
    logic [CM_RUN_W-1:0] run;    // out-of-range windows for a range fault, 0 as 1
    logic [CM_WIN_W-1:0] win;    // window length
    logic [CM_CNT_W-1:0] low;    // a count below it is out of range
    logic [CM_CNT_W-1:0] high;   // a count above it is out of range
  } arp_cm_cfg_t;

  // Result of the last decision of one monitor (CM_STATUS fields) and its judged input.
  typedef struct packed {
    logic [CM_RUN_W-1:0] run;     // run count after the decision
    logic                judge;   // judged input now
    logic                judged;  // the count was compared with the limits
    logic                oor;     // judged and out of range
    logic                no_ans;  // the window had no answer
    logic [CM_CNT_W-1:0] count;   // count of the window, 0 without an answer
  } arp_cm_sts_t;

  // One-cycle fault pulses of one monitor (CM_EVT bits).
  typedef struct packed {
    logic no_edge;  // a judged window had no answer
    logic range;    // RUN consecutive judged windows out of range
  } arp_cm_evt_t;

  // ----------------------------------------------------------------------------------------------
  // Constant tables
  // ----------------------------------------------------------------------------------------------
  // One step list: up to four steps, executed from index 0.
  typedef struct packed {
    logic [2:0]      count;
    arp_step_e [3:0] step;   // step[0] first
  } arp_step_list_t;

  // Step list of a direct mode pair (Table 3 and the downward pairs it omits). A pair that needs
  // a state that does not exist (see arp_pair_via_on) has no direct list: it runs from -> ON,
  // then ON -> to.
  function automatic arp_step_list_t arp_step_list(arp_mode_e from_mode, arp_mode_e to_mode);
    arp_step_list_t l;
    l.count = 3'd0;
    l.step  = {4{STEP_NONE}};
    unique case ({
      from_mode, to_mode
    })
      {
        MODE_OFF, MODE_ON
      } : begin
        l.count   = 3'd2;
        l.step[0] = STEP_LGC_ON;
        l.step[1] = STEP_RAM_ON;
      end
      {
        MODE_FULL_RET, MODE_ON
      } : begin
        l.count   = 3'd4;
        l.step[0] = STEP_LGC_RET_ONRET;
        l.step[1] = STEP_LGC_ONRET_ON;
        l.step[2] = STEP_RAM_RET_ONRET;
        l.step[3] = STEP_RAM_ONRET_ON;
      end
      {
        MODE_MEM_RET, MODE_ON
      } : begin
        l.count   = 3'd3;
        l.step[0] = STEP_LGC_ON;
        l.step[1] = STEP_RAM_RET_ONRET;
        l.step[2] = STEP_RAM_ONRET_ON;
      end
      {
        MODE_ON, MODE_OFF
      } : begin
        l.count   = 3'd2;
        l.step[0] = STEP_RAM_OFF;
        l.step[1] = STEP_LGC_OFF;
      end
      {
        MODE_ON, MODE_FULL_RET
      } : begin
        l.count   = 3'd4;
        l.step[0] = STEP_RAM_ON_ONRET;
        l.step[1] = STEP_RAM_ONRET_RET;
        l.step[2] = STEP_LGC_ON_ONRET;
        l.step[3] = STEP_LGC_ONRET_RET;
      end
      {
        MODE_ON, MODE_MEM_RET
      } : begin
        l.count   = 3'd3;
        l.step[0] = STEP_RAM_ON_ONRET;
        l.step[1] = STEP_RAM_ONRET_RET;
        l.step[2] = STEP_LGC_OFF;
      end
      {
        MODE_FULL_RET, MODE_MEM_RET
      } : begin
        l.count   = 3'd1;
        l.step[0] = STEP_LGC_OFF;
      end
      {
        MODE_FULL_RET, MODE_OFF
      } : begin
        l.count   = 3'd2;
        l.step[0] = STEP_RAM_OFF;
        l.step[1] = STEP_LGC_OFF;
      end
      {
        MODE_MEM_RET, MODE_OFF
      } : begin
        l.count   = 3'd1;
        l.step[0] = STEP_RAM_OFF;
      end
      default: l.count = 3'd0;  // same mode, or a pair that runs through ON
    endcase
    return l;
  endfunction

  // Pairs that run as two sequences through ON: OFF -> MEM_RET, OFF -> FULL_RET, MEM_RET ->
  // FULL_RET.
  function automatic logic arp_pair_via_on(arp_mode_e from_mode, arp_mode_e to_mode);
    return (from_mode == MODE_OFF && to_mode == MODE_MEM_RET) ||
           (from_mode == MODE_OFF && to_mode == MODE_FULL_RET) ||
           (from_mode == MODE_MEM_RET && to_mode == MODE_FULL_RET);
  endfunction

  // True when a transition involves ON at any point (the dependency rule applies to it).
  function automatic logic arp_pair_uses_on(arp_mode_e from_mode, arp_mode_e to_mode);
    return (from_mode != to_mode) &&
        (from_mode == MODE_ON || to_mode == MODE_ON || arp_pair_via_on(from_mode, to_mode));
  endfunction

  // Control values after a step (Tables 1 and 2): {pwrn, retn} of the switch the step drives.
  typedef struct packed {
    logic ram;   // 0: logic controls (lgcpwrn, lgcretn), 1: RAM controls (rampwrn, ramretn)
    logic pwrn;  // power switch control after the step, active low
    logic retn;  // retention switch control after the step, active low
  } arp_step_ctrl_t;

  function automatic arp_step_ctrl_t arp_step_ctrl(arp_step_e s);
    arp_step_ctrl_t c;
    unique case (s)
      STEP_LGC_ON:        c = '{ram: 1'b0, pwrn: 1'b0, retn: 1'b1};
      STEP_LGC_OFF:       c = '{ram: 1'b0, pwrn: 1'b1, retn: 1'b1};
      STEP_LGC_ON_ONRET:  c = '{ram: 1'b0, pwrn: 1'b0, retn: 1'b0};
      STEP_LGC_ONRET_RET: c = '{ram: 1'b0, pwrn: 1'b1, retn: 1'b0};
      STEP_LGC_RET_ONRET: c = '{ram: 1'b0, pwrn: 1'b0, retn: 1'b0};
      STEP_LGC_ONRET_ON:  c = '{ram: 1'b0, pwrn: 1'b0, retn: 1'b1};
      STEP_RAM_ON:        c = '{ram: 1'b1, pwrn: 1'b0, retn: 1'b1};
      STEP_RAM_OFF:       c = '{ram: 1'b1, pwrn: 1'b1, retn: 1'b1};
      STEP_RAM_ON_ONRET:  c = '{ram: 1'b1, pwrn: 1'b0, retn: 1'b0};
      STEP_RAM_ONRET_RET: c = '{ram: 1'b1, pwrn: 1'b1, retn: 1'b0};
      STEP_RAM_RET_ONRET: c = '{ram: 1'b1, pwrn: 1'b0, retn: 1'b0};
      STEP_RAM_ONRET_ON:  c = '{ram: 1'b1, pwrn: 1'b0, retn: 1'b1};
      default:            c = '{ram: 1'b0, pwrn: 1'b1, retn: 1'b1};
    endcase
    return c;
  endfunction

  // PSTATE for a domain mode.
  function automatic logic [PSTATE_W-1:0] arp_mode_pstate(arp_mode_e m);
    unique case (m)
      MODE_MEM_RET:  return PSTATE_MEM_RET;
      MODE_FULL_RET: return PSTATE_FULL_RET;
      MODE_ON:       return PSTATE_ON;
      default:       return PSTATE_OFF;
    endcase
  endfunction

  // Higher of two modes.
  function automatic arp_mode_e arp_mode_max(arp_mode_e a, arp_mode_e b);
    return (a > b) ? a : b;
  endfunction

endpackage
