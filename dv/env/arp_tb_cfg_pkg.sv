// Top-level test-bench configuration: sizes and static topology of the configuration under test,
// typed in from the specification's architecture section (not taken from the design's wrappers).
// ARP_CFG_PHONE selects Phone; the default is Bring-up.
package arp_tb_cfg_pkg;

`ifdef ARP_CFG_PHONE
  localparam string CFG_NAME = "phone";
  localparam int unsigned NUM_PD = 24;
  localparam int unsigned NUM_SLOT = 4;
  localparam int unsigned NUM_CLK = 64;
  localparam int unsigned NUM_PLL = 8;
  localparam int unsigned NUM_DVFS = 4;
  localparam int unsigned NUM_OPP = 16;
  localparam int unsigned NUM_SENSOR = 8;
  localparam int unsigned NUM_RST = 32;
  localparam int unsigned NUM_LGC_SEG = 4;
  localparam int unsigned NUM_RAM_SEG = 2;
  localparam int unsigned QDEPTH = 4;
  localparam int unsigned NUM_BRIDGE = 8;
  localparam int unsigned NUM_WAKE = 32;
  localparam int unsigned NUM_ROSC = 2;  // ring-oscillator monitors per DVFS domain
  localparam int unsigned NUM_BUSY = 4;  // busy inputs per DVFS domain
  localparam int unsigned NUM_CLUSTER = 4;
  localparam int unsigned NUM_WKUP_CMP = 4;  // wake-up timer comparators
  localparam int unsigned NUM_SYS_ROW = 8;  // rows of the system state table
`else
  localparam string CFG_NAME = "bringup";
  localparam int unsigned NUM_PD = 3;
  localparam int unsigned NUM_SLOT = 2;
  localparam int unsigned NUM_CLK = 8;
  localparam int unsigned NUM_PLL = 2;
  localparam int unsigned NUM_DVFS = 1;
  localparam int unsigned NUM_OPP = 4;
  localparam int unsigned NUM_SENSOR = 2;
  localparam int unsigned NUM_RST = 4;
  localparam int unsigned NUM_LGC_SEG = 2;
  localparam int unsigned NUM_RAM_SEG = 1;
  localparam int unsigned QDEPTH = 2;
  localparam int unsigned NUM_BRIDGE = 2;
  localparam int unsigned NUM_WAKE = 4;
  localparam int unsigned NUM_ROSC = 1;
  localparam int unsigned NUM_BUSY = 2;
  localparam int unsigned NUM_CLUSTER = 1;
  localparam int unsigned NUM_WKUP_CMP = 2;
  localparam int unsigned NUM_SYS_ROW = 4;
`endif

  localparam int unsigned NUM_SEG = NUM_LGC_SEG + NUM_RAM_SEG;

  // Clock periods of the test bench, in ps. The PLL clocks run at or above aon_clk; the
  // reference clock runs at 250 MHz unless a test asks for another period with +REF_PS=<ps>
  // (an even number, so that both half periods are whole ps; 52084 is the 19.2 MHz reference
  // clock of a phone), read once when the package is initialized, before any initial block.
  localparam int unsigned AON_PERIOD_PS = 5000;  // 200 MHz
  localparam int unsigned APB_PERIOD_PS = 2500;  // 400 MHz
  localparam int unsigned REF_PERIOD_DEFAULT_PS = 4000;  // 250 MHz reference clock

  function automatic int unsigned ref_period_arg();
    int unsigned ps;
    if (!$value$plusargs("REF_PS=%d", ps)) ps = REF_PERIOD_DEFAULT_PS;
    if (ps < 2 || ps % 2 != 0) $fatal(1, "+REF_PS=%0d: an even period in ps expected", ps);
    return ps;
  endfunction

  // Reference clock period (ps): a run-time setting, fixed from time zero on
  int unsigned REF_PERIOD_PS = ref_period_arg();

  // PLL output periods (ps): 625 MHz down to 200 MHz.
  function automatic int unsigned pll_period_ps(int unsigned p);
    case (p % 4)
      0:       return 1600;
      1:       return 2000;
      2:       return 2500;
      default: return 3200;
    endcase
  endfunction

  // Period (ps) of clock source s: 0 reference clock, 1 + p PLL p.
  function automatic int unsigned src_period_ps(int unsigned s);
    if (s == 0 || s > NUM_PLL) return REF_PERIOD_PS;
    return pll_period_ps(s - 1);
  endfunction

  // Static topology, as the specification's architecture section states it.
  function automatic int unsigned clk_pd(int unsigned c);
    return c % NUM_PD;
  endfunction

  // DVFS domain of clock c, or -1: Phone, clocks of domains 2k and 2k+1 (k < 4) form DVFS domain k;
  // Bring-up, clocks of domains 0 and 1 form DVFS domain 0.
  function automatic int clk_dvfs(int unsigned c);
    int unsigned d;
    d = clk_pd(c);
    if (d / 2 < NUM_DVFS) return int'(d / 2);
    return -1;
  endfunction

  // PLL of DVFS domain k: PLL k in both configurations.
  function automatic int unsigned dvfs_pll(int unsigned k);
    return k;
  endfunction

  function automatic int unsigned rst_pd(int unsigned r);
    return r % NUM_PD;
  endfunction

  function automatic int unsigned rst_clk(int unsigned r);
    return r % NUM_PD;
  endfunction

  // Bit mask of the domains joined by bridge b.
  function automatic logic [31:0] bridge_pd(int unsigned b);
    logic [31:0] m;
    m = '0;
`ifdef ARP_CFG_PHONE
    m[b]   = 1'b1;
    m[b+8] = 1'b1;
    if (b < 4) m[b+16] = 1'b1;
`else
    m[b]   = 1'b1;
    m[b+1] = 1'b1;
`endif
    return m;
  endfunction

  // Reset value of a slot type: even slots Q-Channel (2), odd slots P-Channel (1).
  function automatic logic [1:0] slot_type_rst(int unsigned s);
    return (s % 2 == 0) ? 2'd2 : 2'd1;
  endfunction

endpackage
