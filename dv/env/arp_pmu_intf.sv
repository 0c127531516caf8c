// Always-on side pins of the PMU (everything but APB4), sized for the configuration under test.
// The device, switch and clock models drive the inputs and the monitor samples the outputs at the
// falling edge of aon_clk, half a cycle away from the edges where the design's flops change.
// gclk_rise_t holds the time of the last rising edge of each gated clock, for the clock monitors
// and the ordering checks.
interface arp_pmu_intf (
    input logic aon_clk
);
  import arp_tb_cfg_pkg::*;

  logic por_n;
  logic warm_rst_n;
  logic wdog_rst_n;
  logic irq;  // secure interrupt line (irq_s_o)
  logic irq_ns;  // non-secure interrupt line (irq_ns_o)
  logic [NUM_WAKE-1:0] wake;
  // Device slots
  logic [NUM_PD-1:0][NUM_SLOT-1:0] dev_preq;
  logic [NUM_PD-1:0][NUM_SLOT-1:0][3:0] dev_pstate;
  logic [NUM_PD-1:0][NUM_SLOT-1:0] dev_paccept;
  logic [NUM_PD-1:0][NUM_SLOT-1:0] dev_pdeny;
  logic [NUM_PD-1:0][NUM_SLOT-1:0][3:0] dev_pactive;
  logic [NUM_PD-1:0][NUM_SLOT-1:0] dev_qreqn;
  logic [NUM_PD-1:0][NUM_SLOT-1:0] dev_qacceptn;
  logic [NUM_PD-1:0][NUM_SLOT-1:0] dev_qdeny;
  logic [NUM_PD-1:0][NUM_SLOT-1:0] dev_qactive;
  // Bridges
  logic [NUM_BRIDGE-1:0] brg_qreqn;
  logic [NUM_BRIDGE-1:0] brg_qacceptn;
  logic [NUM_BRIDGE-1:0] brg_qdeny;
  logic [NUM_BRIDGE-1:0] brg_qactive;
  // Power switches, isolation, retention
  logic [NUM_PD-1:0] lgcpwrn;
  logic [NUM_PD-1:0] lgcretn;
  logic [NUM_PD-1:0] rampwrn;
  logic [NUM_PD-1:0] ramretn;
  logic [NUM_PD-1:0][NUM_LGC_SEG-1:0] lgc_seg_en;
  logic [NUM_PD-1:0][NUM_LGC_SEG-1:0] lgc_seg_ack;
  logic [NUM_PD-1:0][NUM_RAM_SEG-1:0] ram_seg_en;
  logic [NUM_PD-1:0][NUM_RAM_SEG-1:0] ram_seg_ack;
  logic [NUM_PD-1:0] iso_en;
  logic [NUM_PD-1:0] ret_save;
  logic [NUM_PD-1:0] ret_restore;
  // Gated clocks and their Q-Channels
  logic [NUM_CLK-1:0] gclk;
  logic [NUM_CLK-1:0] clk_qreqn;
  logic [NUM_CLK-1:0] clk_qacceptn;
  logic [NUM_CLK-1:0] clk_qdeny;
  logic [NUM_CLK-1:0] clk_qactive;
  // Resets
  logic [NUM_RST-1:0] rst_n;
  // PLLs, regulator, sensors
  logic [NUM_PLL-1:0] pll_en;
  logic [NUM_PLL-1:0][7:0] pll_cfg;
  logic [NUM_PLL-1:0] pll_lock;
  // Test-bench control: while bit p is set, PLL p's output clock holds its current level
  logic [NUM_PLL-1:0] pll_stop;
  // Test-bench control of the clock monitor tests: half period (ps) of PLL p's output clock, 0 for
  // the test bench's (a frequency error otherwise); the reference clock's half period (0: the
  // test bench's) and, while ref_stop is set, the reference clock holds its level
  int unsigned pll_half_ps[NUM_PLL];
  int unsigned ref_half_ps;
  logic ref_stop;
  // Test-bench control: while bit p is set, PLL p's model keeps its lock high after the enable
  // falls (a PLL that breaks the pin protocol) and the model-side lock check is off for it
  logic [NUM_PLL-1:0] pll_lock_hold;
  logic [NUM_DVFS-1:0] vreg_req;
  logic [NUM_DVFS-1:0][7:0] vreg_code;
  logic [NUM_DVFS-1:0] vreg_ack;
  logic [NUM_SENSOR-1:0] ts_req;
  logic [NUM_SENSOR-1:0] ts_ack;
  logic [NUM_SENSOR-1:0][9:0] ts_data;
  logic thermtrip;
  // System sleep handshake: the request (driven asynchronously to aon_clk) and the acknowledge
  logic sys_sleep_req;
  logic sys_sleep_ack;

  // Last rising edge of each gated clock, and the shortest phase its configuration allows
  realtime gclk_rise_t[NUM_CLK];
  realtime gclk_min_phase[NUM_CLK];
  // Checks of the clock monitors are enabled (off while por_n is low)
  bit clk_mon_en;
  int n_runt_total;  // runt pulses seen by the monitors
  // Dependency rule in force, written by the scoreboard every aon_clk cycle: [c][p] set when
  // domain p must be ON while domain c is ON or in a transition that uses ON (the table, except a
  // parent newly added to an ON child and a child whose row write is in flight)
  logic [NUM_PD-1:0][NUM_PD-1:0] dep_rule;
  // Debug power requests: the request pins (driven by the test bench, asynchronous to aon_clk)
  // and the acknowledge pins
  logic [NUM_PD-1:0] dbg_req;
  logic [NUM_PD-1:0] dbg_ack;
  // Supply-droop detector inputs, one per DVFS domain (droop_i; driven by the test bench,
  // asynchronous to every clock, low unless a test raises one)
  logic [NUM_DVFS-1:0] droop;
  // Observation points of the wake-up timer and the debug power requests (assigned by the test
  // bench from the top level, read only by their reference models): the unit's reset, the
  // register strobes of ranges 10 and 11 and their read data and event pulses, the timer's
  // timestamp pair, match, late and wake pulses and attributes, the debug hold of each policy
  // unit, the emergency OFF request and each policy unit's status
  logic wk_rst_n;
  logic [1:0] ur_wr;  // [0] timer range, [1] debug range
  logic [1:0] ur_rd;
  logic [1:0][9:0] ur_addr;
  logic [1:0][3:0] ur_strb;
  logic [1:0][31:0] ur_wdata;
  logic [1:0][31:0] ur_rdata;
  logic [1:0][31:0] ur_evt;
  logic [31:0] wk_ts_lo;
  logic [31:0] wk_ts_hi;
  logic [NUM_WKUP_CMP-1:0] wk_match;
  logic [NUM_WKUP_CMP-1:0] wk_late;
  logic [NUM_PD-1:0] wk_wake;
  logic [NUM_WKUP_CMP-1:0] wk_cmp_ns;
  logic [NUM_PD-1:0] pd_ns;
  logic [NUM_PD-1:0] dbg_hold;
  logic [NUM_PD-1:0] emg_off;
  logic [NUM_PD-1:0][1:0] pd_cur_mode;
  logic [NUM_PD-1:0] pd_busy;
  logic [NUM_PD-1:0] pd_fault;
  // Test-bench control: a timestamp jump (the counter flops forced to wk_jump_to at the rising
  // edge after wk_jump_req rises; wk_jump_t is high in the cycle that shows the new value)
  logic wk_jump_req;
  logic [63:0] wk_jump_to;
  logic wk_jump_t;

  for (genvar c = 0; c < NUM_CLK; c++) begin : g_rise
    always @(posedge gclk[c]) gclk_rise_t[c] = $realtime;
  end

endinterface
