// Arroyo-PMU, Phone configuration.
// Function : parameter-only wrapper of arp_pmu_top: 24 domains of four device slots, 64 clocks,
//            eight PLLs, four DVFS domains of 16 points (two ring-oscillator monitors and four
//            busy inputs each), eight sensors, 32 reset domains, four clusters of up to
//            eight members.
//            Static topology tables are built here (shared tables from arp_topo_pkg).
// Latency  : as arp_pmu_top.
// Handshake: as arp_pmu_top.
module arp_pmu_phone
  import arp_pkg::*;
  import arp_topo_pkg::*;
#(
    parameter int unsigned NUM_PD      = 24,
    parameter int unsigned NUM_SLOT    = 4,
    parameter int unsigned NUM_CLK     = 64,
    parameter int unsigned NUM_PLL     = 8,
    parameter int unsigned NUM_DVFS    = 4,
    parameter int unsigned NUM_OPP     = 16,
    parameter int unsigned NUM_SENSOR  = 8,
    parameter int unsigned NUM_RST     = 32,
    parameter int unsigned NUM_LGC_SEG = 4,
    parameter int unsigned NUM_RAM_SEG = 2,
    parameter int unsigned QDEPTH      = 4,
    parameter int unsigned NUM_BRIDGE  = 8,
    parameter int unsigned NUM_WAKE    = 32,
    parameter int unsigned NUM_CLUSTER = 4,
    parameter int unsigned NUM_MEMBER  = 8,
    parameter int unsigned NUM_ROSC    = 2,
    parameter int unsigned NUM_BUSY    = 4,

    // Release after the next
    parameter int unsigned NUM_WKUP_CMP = 4,
    parameter int unsigned NUM_SYS_ROW  = 8
) (
    // Always-on clock and power-on reset
    input logic               aon_clk_i,
    input logic               por_ni,
    // Clock sources of the output clocks
    input logic               ref_clk_i,
    input logic [NUM_PLL-1:0] pll_clk_i,
    // DFT: clock gates transparent in test
    input logic               dft_test_en_i,

    // APB4 register port (apb_clk_i)
    input  logic                  apb_clk_i,
    input  logic                  presetn_i,
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic [    DATA_W-1:0] pwdata_i,
    input  logic [           3:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic                  pready_o,
    output logic [    DATA_W-1:0] prdata_o,
    output logic                  pslverr_o,

    // Interrupts of the secure and non-secure banks (level, aon_clk_i) and wake inputs
    // (asynchronous)
    output logic                irq_s_o,
    output logic                irq_ns_o,
    input  logic [NUM_WAKE-1:0] wake_i,

    // Device slots: P-Channel signals (asynchronous inputs)
    output logic [NUM_PD-1:0][NUM_SLOT-1:0]                dev_preq_o,
    output logic [NUM_PD-1:0][NUM_SLOT-1:0][ PSTATE_W-1:0] dev_pstate_o,
    input  logic [NUM_PD-1:0][NUM_SLOT-1:0]                dev_paccept_i,
    input  logic [NUM_PD-1:0][NUM_SLOT-1:0]                dev_pdeny_i,
    input  logic [NUM_PD-1:0][NUM_SLOT-1:0][PACTIVE_W-1:0] dev_pactive_i,
    // Device slots: Q-Channel signals (asynchronous inputs)
    output logic [NUM_PD-1:0][NUM_SLOT-1:0]                dev_qreqn_o,
    input  logic [NUM_PD-1:0][NUM_SLOT-1:0]                dev_qacceptn_i,
    input  logic [NUM_PD-1:0][NUM_SLOT-1:0]                dev_qdeny_i,
    input  logic [NUM_PD-1:0][NUM_SLOT-1:0]                dev_qactive_i,

    // Bridges: device-side Q-Channel of each combiner (asynchronous inputs)
    output logic [NUM_BRIDGE-1:0] brg_qreqn_o,
    input  logic [NUM_BRIDGE-1:0] brg_qacceptn_i,
    input  logic [NUM_BRIDGE-1:0] brg_qdeny_i,
    input  logic [NUM_BRIDGE-1:0] brg_qactive_i,

    // Power switches and retention, per domain (acknowledges asynchronous)
    output logic [NUM_PD-1:0]                  lgcpwrn_o,
    output logic [NUM_PD-1:0]                  lgcretn_o,
    output logic [NUM_PD-1:0]                  rampwrn_o,
    output logic [NUM_PD-1:0]                  ramretn_o,
    output logic [NUM_PD-1:0][NUM_LGC_SEG-1:0] lgc_seg_en_o,
    input  logic [NUM_PD-1:0][NUM_LGC_SEG-1:0] lgc_seg_ack_i,
    output logic [NUM_PD-1:0][NUM_RAM_SEG-1:0] ram_seg_en_o,
    input  logic [NUM_PD-1:0][NUM_RAM_SEG-1:0] ram_seg_ack_i,
    output logic [NUM_PD-1:0]                  iso_en_o,
    output logic [NUM_PD-1:0]                  ret_save_o,
    output logic [NUM_PD-1:0]                  ret_restore_o,

    // Gated clocks and their Q-Channels (clock devices' inputs asynchronous)
    output logic [NUM_CLK-1:0] gclk_o,
    output logic [NUM_CLK-1:0] clk_qreqn_o,
    input  logic [NUM_CLK-1:0] clk_qacceptn_i,
    input  logic [NUM_CLK-1:0] clk_qdeny_i,
    input  logic [NUM_CLK-1:0] clk_qactive_i,

    // Resets: pins in (asynchronous, active low) and reset domain outputs (active low, released
    // synchronously to each reset domain's target clock)
    input  logic               warm_rst_ni,
    input  logic               wdog_rst_ni,
    output logic [NUM_RST-1:0] rst_no,

    // PLLs (lock asynchronous)
    output logic [NUM_PLL-1:0]                pll_en_o,
    output logic [NUM_PLL-1:0][PLL_CFG_W-1:0] pll_cfg_o,
    input  logic [NUM_PLL-1:0]                pll_lock_i,

    // Voltage regulator, one channel per DVFS domain (acknowledge asynchronous)
    output logic [NUM_DVFS-1:0]              vreg_req_o,
    output logic [NUM_DVFS-1:0][VCODE_W-1:0] vreg_code_o,
    input  logic [NUM_DVFS-1:0]              vreg_ack_i,

    // Thermal sensors (acknowledge asynchronous, data stable while acknowledge high)
    output logic [NUM_SENSOR-1:0]             ts_req_o,
    input  logic [NUM_SENSOR-1:0]             ts_ack_i,
    input  logic [NUM_SENSOR-1:0][TEMP_W-1:0] ts_data_i,
    output logic                              thermtrip_o,

    // Ring-oscillator monitors per DVFS domain (acknowledge asynchronous, count stable while
    // the acknowledge is high)
    output logic [NUM_DVFS-1:0][NUM_ROSC-1:0]                 rosc_req_o,
    input  logic [NUM_DVFS-1:0][NUM_ROSC-1:0]                 rosc_ack_i,
    input  logic [NUM_DVFS-1:0][NUM_ROSC-1:0][ROSC_CNT_W-1:0] rosc_cnt_i,

    // Busy levels of the cores of each DVFS domain (asynchronous)
    input logic [NUM_DVFS-1:0][NUM_BUSY-1:0] busy_i,

    // Supply-droop detectors, one per DVFS domain (asynchronous, active high)
    input logic [NUM_DVFS-1:0] droop_i,

    // System sleep handshake with the system control processor (request asynchronous)
    input  logic sys_sleep_req_i,
    output logic sys_sleep_ack_o,

    // Debug power-up requests per power domain (asynchronous)
    input  logic [NUM_PD-1:0] dbg_pwrup_req_i,
    output logic [NUM_PD-1:0] dbg_pwrup_ack_o
);

  // Topology: the shared tables of arp_topo_pkg, and this configuration's bridges.
  // Bridge b joins domains b and b+8, and for b < 4 also domain b+16.
  function automatic logic [MAX_BRIDGE-1:0][MAX_PD-1:0] f_bridge_pd();
    logic [MAX_BRIDGE-1:0][MAX_PD-1:0] t = '0;
    for (int unsigned b = 0; b < NUM_BRIDGE; b++) begin
      t[b][b]   = 1'b1;
      t[b][b+8] = 1'b1;
      if (b < 4) t[b][b+16] = 1'b1;
    end
    return t;
  endfunction

  localparam logic [MAX_CLK-1:0][PD_IDX_W-1:0] CLK_PD = arp_topo_clk_pd(NUM_CLK, NUM_PD);
  localparam logic [MAX_CLK-1:0][DVFS_IDX_W-1:0] CLK_DVFS = arp_topo_clk_dvfs(
      NUM_CLK, NUM_PD, NUM_DVFS
  );
  localparam logic [MAX_DVFS-1:0][PLL_IDX_W-1:0] DVFS_PLL = arp_topo_dvfs_pll(NUM_DVFS);
  localparam logic [MAX_RST-1:0][PD_IDX_W-1:0] RST_PD = arp_topo_rst_pd(NUM_RST, NUM_PD);
  localparam logic [MAX_RST-1:0][CLK_IDX_W-1:0] RST_CLK = arp_topo_rst_clk(NUM_RST, NUM_PD);
  localparam logic [MAX_BRIDGE-1:0][MAX_PD-1:0] BRIDGE_PD = f_bridge_pd();
  localparam logic [MAX_PD-1:0][MAX_SLOT-1:0][1:0] SLOT_TYPE_RST = arp_topo_slot_type(
      NUM_PD, NUM_SLOT
  );

  arp_pmu_top #(
      .NUM_PD       (NUM_PD),
      .NUM_SLOT     (NUM_SLOT),
      .NUM_CLK      (NUM_CLK),
      .NUM_PLL      (NUM_PLL),
      .NUM_DVFS     (NUM_DVFS),
      .NUM_OPP      (NUM_OPP),
      .NUM_SENSOR   (NUM_SENSOR),
      .NUM_RST      (NUM_RST),
      .NUM_LGC_SEG  (NUM_LGC_SEG),
      .NUM_RAM_SEG  (NUM_RAM_SEG),
      .QDEPTH       (QDEPTH),
      .NUM_BRIDGE   (NUM_BRIDGE),
      .NUM_WAKE     (NUM_WAKE),
      .NUM_CLUSTER  (NUM_CLUSTER),
      .NUM_MEMBER   (NUM_MEMBER),
      .NUM_ROSC     (NUM_ROSC),
      .NUM_BUSY     (NUM_BUSY),
      .NUM_WKUP_CMP (NUM_WKUP_CMP),
      .NUM_SYS_ROW  (NUM_SYS_ROW),
      .CLK_PD       (CLK_PD),
      .CLK_DVFS     (CLK_DVFS),
      .DVFS_PLL     (DVFS_PLL),
      .RST_PD       (RST_PD),
      .RST_CLK      (RST_CLK),
      .BRIDGE_PD    (BRIDGE_PD),
      .SLOT_TYPE_RST(SLOT_TYPE_RST)
  ) u_top (
      .aon_clk_i     (aon_clk_i),
      .por_ni        (por_ni),
      .ref_clk_i     (ref_clk_i),
      .pll_clk_i     (pll_clk_i),
      .dft_test_en_i (dft_test_en_i),
      .apb_clk_i     (apb_clk_i),
      .presetn_i     (presetn_i),
      .psel_i        (psel_i),
      .penable_i     (penable_i),
      .pwrite_i      (pwrite_i),
      .paddr_i       (paddr_i),
      .pwdata_i      (pwdata_i),
      .pstrb_i       (pstrb_i),
      .pprot_i       (pprot_i),
      .pready_o      (pready_o),
      .prdata_o      (prdata_o),
      .pslverr_o     (pslverr_o),
      .irq_s_o       (irq_s_o),
      .irq_ns_o      (irq_ns_o),
      .wake_i        (wake_i),
      .dev_preq_o    (dev_preq_o),
      .dev_pstate_o  (dev_pstate_o),
      .dev_paccept_i (dev_paccept_i),
      .dev_pdeny_i   (dev_pdeny_i),
      .dev_pactive_i (dev_pactive_i),
      .dev_qreqn_o   (dev_qreqn_o),
      .dev_qacceptn_i(dev_qacceptn_i),
      .dev_qdeny_i   (dev_qdeny_i),
      .dev_qactive_i (dev_qactive_i),
      .brg_qreqn_o   (brg_qreqn_o),
      .brg_qacceptn_i(brg_qacceptn_i),
      .brg_qdeny_i   (brg_qdeny_i),
      .brg_qactive_i (brg_qactive_i),
      .lgcpwrn_o     (lgcpwrn_o),
      .lgcretn_o     (lgcretn_o),
      .rampwrn_o     (rampwrn_o),
      .ramretn_o     (ramretn_o),
      .lgc_seg_en_o  (lgc_seg_en_o),
      .lgc_seg_ack_i (lgc_seg_ack_i),
      .ram_seg_en_o  (ram_seg_en_o),
      .ram_seg_ack_i (ram_seg_ack_i),
      .iso_en_o      (iso_en_o),
      .ret_save_o    (ret_save_o),
      .ret_restore_o (ret_restore_o),
      .gclk_o        (gclk_o),
      .clk_qreqn_o   (clk_qreqn_o),
      .clk_qacceptn_i(clk_qacceptn_i),
      .clk_qdeny_i   (clk_qdeny_i),
      .clk_qactive_i (clk_qactive_i),
      .warm_rst_ni   (warm_rst_ni),
      .wdog_rst_ni   (wdog_rst_ni),
      .rst_no        (rst_no),
      .pll_en_o      (pll_en_o),
      .pll_cfg_o     (pll_cfg_o),
      .pll_lock_i    (pll_lock_i),
      .vreg_req_o    (vreg_req_o),
      .vreg_code_o   (vreg_code_o),
      .vreg_ack_i    (vreg_ack_i),
      .ts_req_o      (ts_req_o),
      .ts_ack_i      (ts_ack_i),
      .ts_data_i     (ts_data_i),
      .thermtrip_o   (thermtrip_o),
      .rosc_req_o    (rosc_req_o),
      .rosc_ack_i    (rosc_ack_i),
      .rosc_cnt_i    (rosc_cnt_i),
      .busy_i        (busy_i),
      .droop_i       (droop_i),

      // System sleep handshake
      .sys_sleep_req_i(sys_sleep_req_i),
      .sys_sleep_ack_o(sys_sleep_ack_o),
      .dbg_pwrup_req_i(dbg_pwrup_req_i),
      .dbg_pwrup_ack_o(dbg_pwrup_ack_o)
  );

endmodule
