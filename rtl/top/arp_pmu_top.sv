// Arroyo-PMU top level: power, clock and reset management subsystem.
// Function : connects the APB4 slave, register and interrupt block, per-domain policy units,
//            device channel controllers, Q-Channel combiners, dependency matrix, switch
//            sequencers, inrush arbiter, clock controller and generators, reset controller,
//            PLL manager, DVFS controllers with their AVS units and governors, thermal manager,
//            the clock frequency monitors (every PLL and the reference clock) and the units'
//            register files.
//            Sizes and static topology come from parameters; arp_pmu_phone and arp_pmu_bringup
//            set them. Every control output is driven from a flop.
// Clocks   : apb_clk_i (APB side), aon_clk_i (everything else), and one output clock domain per
//            gated clock (source mux, divider, gate, reset release synchronizers); each clock
//            monitor's edge counter runs in its PLL clock or the reference clock.
// Resets   : por_ni resets the whole block; presetn_i flushes the APB slave's transfer state
//            only (synchronized in it); warm, watchdog and software resets drive the reset
//            outputs.
// Handshake: see the specification's integration section for every port's protocol.
module arp_pmu_top
  import arp_pkg::*;
#(
    parameter int unsigned NUM_PD = 3,
    parameter int unsigned NUM_SLOT = 2,
    parameter int unsigned NUM_CLK = 8,
    parameter int unsigned NUM_PLL = 2,
    parameter int unsigned NUM_DVFS = 1,
    parameter int unsigned NUM_OPP = 4,
    parameter int unsigned NUM_SENSOR = 2,
    parameter int unsigned NUM_RST = 4,
    parameter int unsigned NUM_LGC_SEG = 2,
    parameter int unsigned NUM_RAM_SEG = 1,
    parameter int unsigned QDEPTH = 2,
    parameter int unsigned NUM_BRIDGE = 2,
    parameter int unsigned NUM_WAKE = 4,
    parameter int unsigned NUM_CLUSTER = 1,  // cluster idle units
    parameter int unsigned NUM_MEMBER = 2,  // most member domains per cluster
    parameter int unsigned NUM_ROSC = 1,  // ring-oscillator monitors per DVFS domain
    parameter int unsigned NUM_BUSY = 2,  // busy inputs per DVFS domain (1, 2, 4 or 8)
    parameter int unsigned NUM_WKUP_CMP = 2,  // wake-up timer comparators
    parameter int unsigned NUM_SYS_ROW = 4,  // rows of the system state table
    parameter int unsigned TRACE_DEPTH = 128,  // records of the trace buffer
    // Static topology (entries past the configured count are ignored)
    parameter logic [MAX_CLK-1:0][PD_IDX_W-1:0] CLK_PD = '0,  // power domain of a clock
    parameter logic [MAX_CLK-1:0][DVFS_IDX_W-1:0] CLK_DVFS = '1,  // DVFS domain or DVFS_NONE
    parameter logic [MAX_DVFS-1:0][PLL_IDX_W-1:0] DVFS_PLL = '0,  // PLL of a DVFS domain
    parameter logic [MAX_RST-1:0][PD_IDX_W-1:0] RST_PD = '0,  // power domain of a reset
    parameter logic [MAX_RST-1:0][CLK_IDX_W-1:0] RST_CLK = '0,  // target clock of a reset
    parameter logic [MAX_BRIDGE-1:0][MAX_PD-1:0] BRIDGE_PD = '0,  // domains joined by a bridge
    parameter logic [MAX_PD-1:0][MAX_SLOT-1:0][1:0] SLOT_TYPE_RST = '0  // arp_slot_e reset value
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

    // Ring-oscillator monitors per DVFS domain (acknowledge asynchronous, count stable while
    // the acknowledge is high)
    output logic [NUM_DVFS-1:0][NUM_ROSC-1:0]                 rosc_req_o,
    input  logic [NUM_DVFS-1:0][NUM_ROSC-1:0]                 rosc_ack_i,
    input  logic [NUM_DVFS-1:0][NUM_ROSC-1:0][ROSC_CNT_W-1:0] rosc_cnt_i,

    // Busy levels of the cores of each DVFS domain (asynchronous)
    input logic [NUM_DVFS-1:0][NUM_BUSY-1:0] busy_i,

    // Supply-droop detectors, one per DVFS domain (asynchronous, active high)
    input logic [NUM_DVFS-1:0] droop_i,

    // Thermal sensors (acknowledge asynchronous, data stable while acknowledge high)
    output logic [NUM_SENSOR-1:0]             ts_req_o,
    input  logic [NUM_SENSOR-1:0]             ts_ack_i,
    input  logic [NUM_SENSOR-1:0][TEMP_W-1:0] ts_data_i,
    output logic                              thermtrip_o,

    // System sleep handshake with the system control processor (request asynchronous,
    // four-phase; acknowledge a flop)
    input  logic sys_sleep_req_i,
    output logic sys_sleep_ack_o,

    // Debug power-up requests per power domain (asynchronous, four-phase; acknowledges flops)
    input  logic [NUM_PD-1:0] dbg_pwrup_req_i,
    output logic [NUM_PD-1:0] dbg_pwrup_ack_o
);

  import arp_reg_pkg::*;

  `include "arp_assert.svh"

  localparam int unsigned NUM_SRC = NUM_PLL + 1;  // reference clock and every PLL

  // ----------------------------------------------------------------------------------------------
  // Elaboration checks
  // ----------------------------------------------------------------------------------------------
  if (NUM_PD < 1 || NUM_PD > MAX_PD) begin : g_err_1
    $error("NUM_PD out of range");
  end
  if (NUM_SLOT < 1 || NUM_SLOT > MAX_SLOT) begin : g_err_2
    $error("NUM_SLOT out of range");
  end
  if (NUM_CLK < 1 || NUM_CLK > MAX_CLK) begin : g_err_3
    $error("NUM_CLK out of range");
  end
  if (NUM_PLL < 1 || NUM_PLL > MAX_PLL) begin : g_err_4
    $error("NUM_PLL out of range");
  end
  if (NUM_DVFS < 1 || NUM_DVFS > MAX_DVFS) begin : g_err_5
    $error("NUM_DVFS out of range");
  end
  if (NUM_OPP < 2 || NUM_OPP > MAX_OPP) begin : g_err_6
    $error("NUM_OPP out of range");
  end
  if (NUM_SENSOR < 1 || NUM_SENSOR > MAX_SENSOR) begin : g_err_7
    $error("NUM_SENSOR out of range");
  end
  if (NUM_RST < 1 || NUM_RST > MAX_RST) begin : g_err_8
    $error("NUM_RST out of range");
  end
  if (NUM_LGC_SEG < 1 || NUM_LGC_SEG > MAX_SEG) begin : g_err_9
    $error("NUM_LGC_SEG out of range");
  end
  if (NUM_RAM_SEG < 1 || NUM_RAM_SEG > MAX_SEG) begin : g_err_10
    $error("NUM_RAM_SEG out of range");
  end
  if (QDEPTH < 1 || QDEPTH > MAX_QDEPTH) begin : g_err_11
    $error("QDEPTH out of range");
  end
  if (NUM_BRIDGE < 1 || NUM_BRIDGE > MAX_BRIDGE) begin : g_err_12
    $error("NUM_BRIDGE out of range");
  end
  if (NUM_WAKE < 1 || NUM_WAKE > MAX_WAKE) begin : g_err_13
    $error("NUM_WAKE out of range");
  end
  if (NUM_CLUSTER < 1 || NUM_CLUSTER > MAX_CLUSTER) begin : g_err_23
    $error("NUM_CLUSTER out of range");
  end
  if (NUM_MEMBER < 1 || NUM_MEMBER > NUM_PD - 1) begin : g_err_24
    $error("NUM_MEMBER out of range");
  end
  if (NUM_ROSC < 1 || NUM_ROSC > MAX_ROSC) begin : g_err_25
    $error("NUM_ROSC out of range");
  end
  if (NUM_BUSY != 1 && NUM_BUSY != 2 && NUM_BUSY != 4 && NUM_BUSY != MAX_BUSY) begin : g_err_26
    $error("NUM_BUSY must be 1, 2, 4 or 8");
  end
  if (NUM_WKUP_CMP < 1 || NUM_WKUP_CMP > MAX_WKUP_CMP) begin : g_err_27
    $error("NUM_WKUP_CMP out of range");
  end
  if (NUM_SYS_ROW < 2 || NUM_SYS_ROW > MAX_SYS_ROW) begin : g_err_28
    $error("NUM_SYS_ROW out of range");
  end
  for (genvar c = 0; c < NUM_CLK; c++) begin : g_chk_clk
    if (32'(CLK_PD[c]) >= NUM_PD) begin : g_err_14
      $error("CLK_PD entry out of range");
    end
    if (CLK_DVFS[c] != DVFS_NONE && 32'(CLK_DVFS[c]) >= NUM_DVFS) begin : g_err_15
      $error("CLK_DVFS bad entry");
    end
  end
  for (genvar k = 0; k < NUM_DVFS; k++) begin : g_chk_dvfs
    if (32'(DVFS_PLL[k]) >= NUM_PLL) begin : g_err_16
      $error("DVFS_PLL entry out of range");
    end
    // The PLL manager takes one relock request per PLL: each DVFS domain owns its PLL
    for (genvar j = 0; j < k; j++) begin : g_chk_share
      if (DVFS_PLL[j] == DVFS_PLL[k]) begin : g_err_22
        $error("two DVFS domains share a PLL");
      end
    end
  end
  for (genvar r = 0; r < NUM_RST; r++) begin : g_chk_rst
    if (32'(RST_PD[r]) >= NUM_PD) begin : g_err_17
      $error("RST_PD entry out of range");
    end
    if (32'(RST_CLK[r]) >= NUM_CLK) begin : g_err_18
      $error("RST_CLK entry out of range");
    end
  end
  for (genvar b = 0; b < NUM_BRIDGE; b++) begin : g_chk_brg
    if ($countones(BRIDGE_PD[b][NUM_PD-1:0]) < 2) begin : g_err_19
      $error("a bridge joins fewer than 2 domains");
    end
    if ($countones(BRIDGE_PD[b][NUM_PD-1:0]) > MAX_FANIN) begin : g_err_20
      $error("bridge fan-in above maximum");
    end
    if (NUM_PD < MAX_PD && BRIDGE_PD[b][MAX_PD-1:NUM_PD] != '0) begin : g_err_21
      $error("BRIDGE_PD past NUM_PD");
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Resets of the block itself
  // ----------------------------------------------------------------------------------------------
  // presetn_i is not a reset of any flop: an asynchronous assertion at one end of the register
  // FIFOs would reach logic of the other clock that it does not reset. The APB slave takes it
  // through a synchronizer as a flush (see the register block's microarchitecture).
  logic aon_rst_n;  // por_ni, asynchronous assertion, release synchronized to aon_clk_i
  logic apb_rst_n;  // por_ni, asynchronous assertion, release synchronized to apb_clk_i
  // Release acknowledges of the block's own reset synchronizers: nothing waits for them
  logic aon_rst_rel;
  logic apb_rst_rel;

  arp_rst_sync u_aon_rst_sync (
      .clk_i     (aon_clk_i),
      .arst_ni   (por_ni),
      .test_en_i (dft_test_en_i),
      .rst_no    (aon_rst_n),
      .ack_clk_i (aon_clk_i),
      .ack_rst_ni(por_ni),
      .rel_ack_o (aon_rst_rel)
  );

  arp_rst_sync u_apb_rst_sync (
      .clk_i     (apb_clk_i),
      .arst_ni   (por_ni),
      .test_en_i (dft_test_en_i),
      .rst_no    (apb_rst_n),
      .ack_clk_i (apb_clk_i),
      .ack_rst_ni(por_ni),
      .rel_ack_o (apb_rst_rel)
  );

  // ----------------------------------------------------------------------------------------------
  // Internal nets
  // ----------------------------------------------------------------------------------------------
  // Register port crossing
  logic cmd_valid;
  logic cmd_ready;
  arp_reg_cmd_t cmd;
  logic rsp_valid;
  logic rsp_ready;
  arp_reg_rsp_t rsp;

  // Register block outputs
  arp_pol_push_t [NUM_PD-1:0] pol_push;
  logic [NUM_PD-1:0] pol_push_ready;
  arp_pd_cfg_t [NUM_PD-1:0] pd_cfg;
  logic [NUM_PD-1:0][NUM_SLOT-1:0][1:0] slot_type;
  logic [NUM_PD-1:0] pd_wake;
  logic [NUM_PD-1:0] wkup_wake;
  logic [NUM_PD-1:0] fault_clr;
  logic [NUM_PD-1:0] seq_clr;  // via the policy unit
  arp_pd_sts_t [NUM_PD-1:0] pd_sts;
  arp_pd_evt_t [NUM_PD-1:0] pd_evt;
  logic [BUDGET_W-1:0] inrush_budget;
  logic [AGE_W-1:0] inrush_age;
  logic [BUDGET_W-1:0] inrush_in_use;
  logic inrush_cfg_err;
  logic [TIMEOUT_W-1:0] ack_timeout;
  logic dly_tick;
  arp_clk_cfg_t [NUM_CLK-1:0] clk_cfg;
  arp_clk_sts_t [NUM_CLK-1:0] clk_sts;
  arp_rst_cfg_t [NUM_RST-1:0] rst_cfg;
  logic [NUM_RST-1:0] rst_released;
  arp_rst_cause_t rst_reason;
  logic sys_rst_req;
  logic [TIMEOUT_W-1:0] devch_timeout;
  logic [NUM_PD-1:0][NUM_SLOT+NUM_BRIDGE-1:0] devch_to_evt;
  // Unit range register ports, indexed by RANGE_* (a unit connects its element; the element of
  // a range with no unit answers zero)
  arp_sub_req_t [NUM_RANGE-1:0] sub_req;
  arp_sub_rsp_t [NUM_RANGE-1:0] sub_rsp;
  // Responses of the units of ranges 9 to 11, which reach sub_rsp only while served
  arp_sub_rsp_t [NUM_RANGE-1:0] unit_rsp;
  // Attribute of each wake-up timer comparator (1: non-secure), SEC_WKUP_NS of the security range
  logic [NUM_WKUP_CMP-1:0] wkup_ns;
  logic [NUM_WKUP_CMP-1:0] wkup_ns_next;  // its value at the end of this cycle
  // Security attributes to the units, and the instance attributes the unit ranges report
  arp_sec_attr_t sec_attr;
  arp_sec_attr_t sec_attr_next;
  logic [NUM_RANGE-1:0][INST_W-1:0] range_ns;
  logic [NUM_RANGE-1:0][INST_W-1:0] range_ns_next;

  // Dependency matrix
  arp_dep_wr_t dep_wr;
  logic dep_wr_ready;
  arp_dep_rsp_t dep_rsp;
  logic [NUM_PD-1:0][NUM_PD-1:0] dep_row;
  logic dep_busy;
  logic [NUM_PD-1:0] need_on;
  logic [NUM_PD-1:0] is_on;
  logic [NUM_PD-1:0] raise;
  logic [NUM_PD-1:0] parents_ready;
  logic [NUM_PD-1:0] children_clear;

  // Policy <-> device channels, sequencers
  arp_devch_req_t [NUM_PD-1:0] devch_req;
  arp_devch_rsp_t [NUM_PD-1:0] devch_rsp;
  arp_mode_e [NUM_PD-1:0] dev_act;
  arp_seq_req_t [NUM_PD-1:0] seq_req;
  arp_seq_rsp_t [NUM_PD-1:0] seq_rsp;

  // Bridge slots: [domain][bridge] on the device channel side, [bridge][domain] on the
  // combiner side
  logic [NUM_PD-1:0][NUM_BRIDGE-1:0] dch_brg_qreqn;
  logic [NUM_PD-1:0][NUM_BRIDGE-1:0] dch_brg_qacceptn;
  logic [NUM_PD-1:0][NUM_BRIDGE-1:0] dch_brg_qdeny;
  logic [NUM_PD-1:0][NUM_BRIDGE-1:0] dch_brg_qactive;
  logic [NUM_BRIDGE-1:0][NUM_PD-1:0] cmb_qreqn;
  logic [NUM_BRIDGE-1:0][NUM_PD-1:0] cmb_qacceptn;
  logic [NUM_BRIDGE-1:0][NUM_PD-1:0] cmb_qdeny;
  logic [NUM_BRIDGE-1:0][NUM_PD-1:0] cmb_qactive;

  // Sequencers <-> arbiter, clock and reset control
  arp_arb_req_t [NUM_PD-1:0] arb_req;
  logic [NUM_PD-1:0] arb_gnt;
  logic [NUM_PD-1:0][WEIGHT_W-1:0] lgc_weight;
  logic [NUM_PD-1:0][WEIGHT_W-1:0] ram_weight;
  logic [NUM_PD-1:0] lat_crit;
  arp_clk_dom_req_t [NUM_PD-1:0] clk_dom_req;
  arp_clk_dom_rsp_t [NUM_PD-1:0] clk_dom_rsp;
  logic [NUM_PD-1:0] pd_rst_req;
  logic [NUM_PD-1:0] pd_rst_ack;

  // Clock controller <-> generators
  arp_clkgen_ctl_t [NUM_CLK-1:0] gen_ctl;
  arp_clkgen_sts_t [NUM_CLK-1:0] gen_sts;
  logic [NUM_CLK-1:0] clk_free;
  logic [NUM_SRC-1:0] src_clk;
  logic [NUM_RST-1:0] rst_tgt_clk;

  // Hooks of the PLL manager and DVFS controller into the clock controller
  logic [NUM_DVFS-1:0] dvfs_div_req;
  logic [NUM_DVFS-1:0][DIV_W-1:0] dvfs_div_m1;
  logic [NUM_DVFS-1:0] dvfs_div_ack;
  logic [NUM_PLL-1:0] pll_fallback_req;
  logic [NUM_PLL-1:0] pll_fallback_ack;
  logic thermal_trip;

  // PLL manager
  arp_pll_timing_t pll_timing;
  arp_pll_sw_req_t [NUM_PLL-1:0] pll_sw_req;
  logic [NUM_PLL-1:0] pll_loss_clr;
  arp_pll_sts_t [NUM_PLL-1:0] pll_sts;
  arp_pll_evt_t [NUM_PLL-1:0] pll_evt;
  arp_pll_cfg_req_t [NUM_PLL-1:0] pll_cfg_req;
  arp_pll_cfg_rsp_t [NUM_PLL-1:0] pll_cfg_rsp;
  logic [NUM_PLL-1:0][PLL_CFG_W-1:0] pll_cfg_cur;

  // Clock frequency monitors: monitor p of PLL p, monitor NUM_PLL of the reference clock; the PLL
  // manager's judged level and the monitors' faults taken as lock losses
  arp_cm_cfg_t [NUM_PLL:0] cm_cfg;
  arp_cm_sts_t [NUM_PLL:0] cm_sts;
  arp_cm_evt_t [NUM_PLL:0] cm_evt;
  logic [NUM_PLL-1:0] pll_judged;
  logic [NUM_PLL-1:0] pll_mon_fault;
  logic cm_ref_mon_fault;  // the reference clock's monitor has no fallback: always low

  // DVFS controllers
  arp_opp_t [NUM_DVFS-1:0][NUM_OPP-1:0] dvfs_opp;
  arp_dvfs_timing_t [NUM_DVFS-1:0] dvfs_timing;
  logic [NUM_DVFS-1:0] dvfs_req_valid;
  logic [NUM_DVFS-1:0][OPP_W-1:0] dvfs_req_opp;
  logic [NUM_DVFS-1:0] dvfs_fault_clr;
  arp_dvfs_sts_t [NUM_DVFS-1:0] dvfs_sts;
  logic [NUM_DVFS-1:0][OPP_W-1:0] dvfs_req_cur;  // requested index
  arp_dvfs_evt_t [NUM_DVFS-1:0] dvfs_evt;
  // Droop throttle units: configuration, enable and hold to the generators, starts and counts
  arp_droop_cfg_t [NUM_DVFS-1:0] droop_cfg;
  logic [NUM_DVFS-1:0] droop_en;
  logic [NUM_DVFS-1:0] droop_hold;
  logic [NUM_DVFS-1:0] droop_start;
  logic [NUM_DVFS-1:0][31:0] droop_cnt;
  arp_pll_cfg_req_t [NUM_DVFS-1:0] dvfs_pll_req;
  logic [NUM_DVFS-1:0] dvfs_emg_done;
  logic [NUM_DVFS-1:0] dvfs_opp_wr;
  logic [NUM_DVFS-1:0] dvfs_req_v_gov;
  logic [NUM_DVFS-1:0][OPP_W-1:0] dvfs_req_opp_gov;

  // AVS units
  logic [NUM_DVFS-1:0] avs_en;
  logic [NUM_DVFS-1:0][AVS_STEP_W-1:0] avs_up_step;
  logic [NUM_DVFS-1:0][NUM_ROSC-1:0] avs_mon_en;
  logic [NUM_DVFS-1:0][NUM_ROSC-1:0] avs_fail_clr;
  arp_avs_timing_t [NUM_DVFS-1:0] avs_timing;
  arp_avs_ent_t [NUM_DVFS-1:0][NUM_OPP-1:0] avs_ent;
  arp_avs_ofs_t [NUM_DVFS-1:0][NUM_OPP-1:0] avs_ofs;
  logic [NUM_DVFS-1:0] avs_tab_wr;
  arp_avs_ofs_wr_t [NUM_DVFS-1:0] avs_ofs_wr;
  arp_avs_sts_t [NUM_DVFS-1:0] avs_sts;
  arp_avs_cnt_t [NUM_DVFS-1:0][NUM_ROSC-1:0] avs_cnt;
  arp_avs_evt_t [NUM_DVFS-1:0] avs_evt;

  // DVFS governors
  arp_gov_cfg_t [NUM_DVFS-1:0] gov_cfg;
  logic [NUM_DVFS-1:0] gov_restart;
  logic [NUM_DVFS-1:0] gov_dec_clr;
  arp_gov_sts_t [NUM_DVFS-1:0] gov_sts;
  logic [NUM_DVFS-1:0][GOV_BUSY_W-1:0] gov_busy_cnt;
  logic [NUM_DVFS-1:0][GOV_DEC_W-1:0] gov_up_decs;
  logic [NUM_DVFS-1:0][GOV_DEC_W-1:0] gov_down_decs;
  logic [NUM_DVFS-1:0] gov_evt_req;

  // Thermal manager
  logic [NUM_SENSOR-1:0] ts_en;
  logic [AVG_K_W-1:0] ts_avg_k;
  arp_ts_timing_t ts_timing;
  arp_ts_thr_t [NUM_SENSOR-1:0] ts_thr;
  logic [NUM_SENSOR-1:0][NUM_DVFS-1:0] th_cap_map;
  arp_th_cap_t [NUM_DVFS-1:0] th_cap_cfg;
  logic [NUM_PD-1:0] emg_mask;
  arp_emg_timing_t emg_timing;
  logic emg_trig;
  arp_ts_sts_t [NUM_SENSOR-1:0] ts_sts;
  arp_ts_evt_t [NUM_SENSOR-1:0] ts_evt;
  logic [NUM_SENSOR-1:0] ts_crit_seen;
  arp_emg_sts_t emg_sts;
  arp_emg_evt_t emg_evt;
  logic [NUM_DVFS-1:0][OPP_W-1:0] th_cap;
  logic [NUM_DVFS-1:0][OPP_W-1:0] dvfs_cap;
  logic emerg;
  arp_emg_pd_t emg_pd;
  logic [NUM_PD-1:0] pd_off;

  // System power-state controller: synchronized wake inputs, the system target of each policy
  // unit and its drop, and the row's DVFS requests
  logic [NUM_WAKE-1:0] wake_sync;
  arp_sys_tgt_t [NUM_PD-1:0] sys_tgt;
  logic [NUM_PD-1:0] sys_drop;
  logic [NUM_DVFS-1:0] sys_dvfs_v;
  logic [NUM_DVFS-1:0][OPP_W-1:0] sys_dvfs_opp;
  // Debug power requests: the hold of each domain's target at ON
  logic [NUM_PD-1:0] dbg_hold;
  // Security violation of the register block's execute stage, for the trace buffer
  logic sec_viol;
  logic [APB_ADDR_W-1:0] sec_viol_addr;
  logic sec_viol_write;

  assign src_clk = {pll_clk_i, ref_clk_i};

  // ----------------------------------------------------------------------------------------------
  // Register port and register/interrupt block
  // ----------------------------------------------------------------------------------------------
  // Configuration sizes of the register map's address decode
  localparam arp_reg_cfg_t REG_CFG = '{
      num_pd: NUM_PD,
      num_clk: NUM_CLK,
      num_rst: NUM_RST,
      num_pll: NUM_PLL,
      num_dvfs: NUM_DVFS,
      num_opp: NUM_OPP,
      num_sensor: NUM_SENSOR,
      num_cluster: NUM_CLUSTER,
      num_rosc: NUM_ROSC,
      num_wkup: NUM_WKUP_CMP,
      num_sys_row: NUM_SYS_ROW
  };

  arp_apb_if #(
      .REG_CFG(REG_CFG)
  ) u_apb_if (
      .apb_clk_i  (apb_clk_i),
      .apb_rst_ni (apb_rst_n),
      .presetn_i  (presetn_i),
      .psel_i     (psel_i),
      .penable_i  (penable_i),
      .pwrite_i   (pwrite_i),
      .paddr_i    (paddr_i),
      .pwdata_i   (pwdata_i),
      .pstrb_i    (pstrb_i),
      .pprot_i    (pprot_i),
      .pready_o   (pready_o),
      .prdata_o   (prdata_o),
      .pslverr_o  (pslverr_o),
      .aon_clk_i  (aon_clk_i),
      .aon_rst_ni (aon_rst_n),
      .cmd_valid_o(cmd_valid),
      .cmd_ready_i(cmd_ready),
      .cmd_o      (cmd),
      .rsp_valid_i(rsp_valid),
      .rsp_ready_o(rsp_ready),
      .rsp_i      (rsp)
  );

  arp_regs #(
      .NUM_PD       (NUM_PD),
      .NUM_SLOT     (NUM_SLOT),
      .NUM_CLK      (NUM_CLK),
      .NUM_PLL      (NUM_PLL),
      .NUM_DVFS     (NUM_DVFS),
      .NUM_SENSOR   (NUM_SENSOR),
      .NUM_RST      (NUM_RST),
      .NUM_BRIDGE   (NUM_BRIDGE),
      .NUM_WAKE     (NUM_WAKE),
      .QDEPTH       (QDEPTH),
      .NUM_WKUP_CMP (NUM_WKUP_CMP),
      .NUM_CLUSTER  (NUM_CLUSTER),
      .SLOT_TYPE_RST(SLOT_TYPE_RST),
      .CLK_PD       (CLK_PD),
      .RST_PD       (RST_PD)
  ) u_regs (
      .aon_clk_i       (aon_clk_i),
      .aon_rst_ni      (aon_rst_n),
      .cmd_valid_i     (cmd_valid),
      .cmd_ready_o     (cmd_ready),
      .cmd_i           (cmd),
      .rsp_valid_o     (rsp_valid),
      .rsp_ready_i     (rsp_ready),
      .rsp_o           (rsp),
      .pol_push_o      (pol_push),
      .pol_push_ready_i(pol_push_ready),
      .pd_cfg_o        (pd_cfg),
      .slot_type_o     (slot_type),
      .fault_clr_o     (fault_clr),
      .pd_sts_i        (pd_sts),
      .pd_evt_i        (pd_evt),
      .devch_timeout_o (devch_timeout),
      .devch_to_evt_i  (devch_to_evt),
      .wake_i          (wake_i),
      .pd_wake_o       (pd_wake),
      .dep_wr_o        (dep_wr),
      .dep_wr_ready_i  (dep_wr_ready),
      .dep_rsp_i       (dep_rsp),
      .dep_row_i       (dep_row),
      .dep_busy_i      (dep_busy),
      .inrush_budget_o (inrush_budget),
      .inrush_age_o    (inrush_age),
      .inrush_in_use_i (inrush_in_use),
      .inrush_cfg_err_i(inrush_cfg_err),
      .ack_timeout_o   (ack_timeout),
      .dly_tick_o      (dly_tick),
      .clk_cfg_o       (clk_cfg),
      .clk_sts_i       (clk_sts),
      .rst_cfg_o       (rst_cfg),
      .rst_released_i  (rst_released),
      .rst_reason_i    (rst_reason),
      .sys_rst_req_o   (sys_rst_req),
      .sub_req_o       (sub_req),
      .sub_rsp_i       (sub_rsp),
      .sec_attr_o      (sec_attr),
      .sec_attr_next_o (sec_attr_next),
      .range_ns_i      (range_ns),
      .range_ns_next_i (range_ns_next),
      // The wake-up timer's register file takes the comparator attributes (SEC_WKUP_NS)
      .wkup_ns_o       (wkup_ns),
      .wkup_ns_next_o  (wkup_ns_next),
      .wake_sync_o     (wake_sync),
      .irq_s_o         (irq_s_o),
      .irq_ns_o        (irq_ns_o),
      // The trace buffer records each security violation
      .sec_viol_o      (sec_viol),
      .sec_viol_addr_o (sec_viol_addr),
      .sec_viol_write_o(sec_viol_write)
  );

  // Unit ranges no unit serves at the top level: no unit answers (a unit that sets its
  // REG_RANGES_MAPPED bit connects its element instead; the register block serves the
  // security range itself). The cluster range and the wake-up timer report instance attributes
  // (below). The units of ranges 9 to 12 answer into unit_rsp, passed on only while their range
  // is served.
  for (genvar r = 0; r < NUM_RANGE; r++) begin : g_range_tie
    if (r >= RANGE_SYS) begin : g_late
      assign sub_rsp[r] = REG_RANGES_MAPPED[r] ? unit_rsp[r] : '0;
    end else if (!REG_RANGES_MAPPED[r] || (r == RANGE_SEC)) begin : g_unmapped
      assign sub_rsp[r]  = '0;
      assign unit_rsp[r] = '0;
    end else begin : g_unit
      assign unit_rsp[r] = '0;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Dependency matrix
  // ----------------------------------------------------------------------------------------------
  arp_dep_matrix #(
      .NUM_PD(NUM_PD)
  ) u_dep (
      .aon_clk_i       (aon_clk_i),
      .aon_rst_ni      (aon_rst_n),
      .wr_i            (dep_wr),
      .wr_ready_o      (dep_wr_ready),
      .rsp_o           (dep_rsp),
      .row_o           (dep_row),
      .busy_o          (dep_busy),
      .need_on_i       (need_on),
      .is_on_i         (is_on),
      .raise_o         (raise),
      .parents_ready_o (parents_ready),
      .children_clear_o(children_clear)
  );

  // ----------------------------------------------------------------------------------------------
  // Per power domain: policy unit, device channel controller, switch sequencer
  // ----------------------------------------------------------------------------------------------
  // Cluster hold of each domain (from the cluster units below)
  logic      [NUM_PD-1:0] clu_hold;
  arp_mode_e [NUM_PD-1:0] clu_mode;

  for (genvar d = 0; d < NUM_PD; d++) begin : g_pd
    // Bridges that touch this domain
    localparam logic [NUM_BRIDGE-1:0] BRG_MASK = brg_mask_of(PD_IDX_W'(d));

    assign lgc_weight[d] = pd_cfg[d].lgc_weight;
    assign ram_weight[d] = pd_cfg[d].ram_weight;
    assign lat_crit[d]   = pd_cfg[d].lat_crit;

    arp_pd_policy #(
        .QDEPTH(QDEPTH)
    ) u_policy (
        .aon_clk_i       (aon_clk_i),
        .aon_rst_ni      (aon_rst_n),
        .push_i          (pol_push[d]),
        .push_ready_o    (pol_push_ready[d]),
        .cfg_i           (pd_cfg[d]),
        .wake_i          (pd_wake[d] | wkup_wake[d]),  // wake inputs and the wake-up timer
        .dev_act_i       (dev_act[d]),
        .raise_i         (raise[d]),
        .parents_ready_i (parents_ready[d]),
        .children_clear_i(children_clear[d]),
        .emerg_off_i     (emg_pd.off[d]),
        .emerg_retry_i   (emg_pd.retry_ival),
        .frozen_i        (emg_pd.frozen),
        .clu_hold_i      (clu_hold[d]),
        .clu_mode_i      (clu_mode[d]),
        .sys_tgt_i       (sys_tgt[d]),
        .sys_drop_o      (sys_drop[d]),
        .dbg_hold_i      (dbg_hold[d]),
        .need_on_o       (need_on[d]),
        .is_on_o         (is_on[d]),
        .devch_req_o     (devch_req[d]),
        .devch_rsp_i     (devch_rsp[d]),
        .seq_req_o       (seq_req[d]),
        .seq_rsp_i       (seq_rsp[d]),
        .fault_clr_i     (fault_clr[d]),
        .seq_clr_o       (seq_clr[d]),
        .clk_idle_i      (clk_dom_rsp[d].idle),
        .sts_o           (pd_sts[d]),
        .evt_o           (pd_evt[d])
    );

    arp_devch #(
        .NUM_SLOT  (NUM_SLOT),
        .NUM_BRIDGE(NUM_BRIDGE),
        .BRG_MASK  (BRG_MASK)
    ) u_devch (
        .aon_clk_i     (aon_clk_i),
        .aon_rst_ni    (aon_rst_n),
        .req_i         (devch_req[d]),
        .rsp_o         (devch_rsp[d]),
        .slot_type_i   (slot_type[d]),
        .dist_mode_i   (pd_cfg[d].dist_mode),
        .act_o         (dev_act[d]),
        .timeout_i     (devch_timeout),
        .to_evt_o      (devch_to_evt[d]),
        .preq_o        (dev_preq_o[d]),
        .pstate_o      (dev_pstate_o[d]),
        .paccept_i     (dev_paccept_i[d]),
        .pdeny_i       (dev_pdeny_i[d]),
        .pactive_i     (dev_pactive_i[d]),
        .qreqn_o       (dev_qreqn_o[d]),
        .qacceptn_i    (dev_qacceptn_i[d]),
        .qdeny_i       (dev_qdeny_i[d]),
        .qactive_i     (dev_qactive_i[d]),
        .brg_qreqn_o   (dch_brg_qreqn[d]),
        .brg_qacceptn_i(dch_brg_qacceptn[d]),
        .brg_qdeny_i   (dch_brg_qdeny[d]),
        .brg_qactive_i (dch_brg_qactive[d])
    );

    arp_pd_seq #(
        .NUM_LGC_SEG(NUM_LGC_SEG),
        .NUM_RAM_SEG(NUM_RAM_SEG)
    ) u_seq (
        .aon_clk_i    (aon_clk_i),
        .aon_rst_ni   (aon_rst_n),
        .req_i        (seq_req[d]),
        .rsp_o        (seq_rsp[d]),
        .fault_clr_i  (seq_clr[d]),
        .dly_i        (pd_cfg[d].dly),
        .dly_tick_i   (dly_tick),
        .ack_timeout_i(ack_timeout),
        .arb_req_o    (arb_req[d]),
        .arb_gnt_i    (arb_gnt[d]),
        .clk_req_o    (clk_dom_req[d]),
        .clk_rsp_i    (clk_dom_rsp[d]),
        .rst_req_o    (pd_rst_req[d]),
        .rst_ack_i    (pd_rst_ack[d]),
        .lgcpwrn_o    (lgcpwrn_o[d]),
        .lgcretn_o    (lgcretn_o[d]),
        .rampwrn_o    (rampwrn_o[d]),
        .ramretn_o    (ramretn_o[d]),
        .lgc_seg_en_o (lgc_seg_en_o[d]),
        .lgc_seg_ack_i(lgc_seg_ack_i[d]),
        .ram_seg_en_o (ram_seg_en_o[d]),
        .ram_seg_ack_i(ram_seg_ack_i[d]),
        .iso_en_o     (iso_en_o[d]),
        .ret_save_o   (ret_save_o[d]),
        .ret_restore_o(ret_restore_o[d])
    );

    // Bridge slot wiring: transpose [domain][bridge] <-> [bridge][domain]
    for (genvar b = 0; b < NUM_BRIDGE; b++) begin : g_brg_slot
      assign cmb_qreqn[b][d]        = dch_brg_qreqn[d][b];
      assign dch_brg_qacceptn[d][b] = cmb_qacceptn[b][d];
      assign dch_brg_qdeny[d][b]    = cmb_qdeny[b][d];
      assign dch_brg_qactive[d][b]  = cmb_qactive[b][d];
    end
  end

  // Bridges touching domain d (constant function over the topology table)
  function automatic logic [NUM_BRIDGE-1:0] brg_mask_of(logic [PD_IDX_W-1:0] d);
    logic [NUM_BRIDGE-1:0] m;
    for (int unsigned b = 0; b < NUM_BRIDGE; b++) m[b] = BRIDGE_PD[b][d];
    return m;
  endfunction

  // ----------------------------------------------------------------------------------------------
  // Q-Channel combiners, one per bridge
  // ----------------------------------------------------------------------------------------------
  for (genvar b = 0; b < NUM_BRIDGE; b++) begin : g_brg
    arp_qch_combiner #(
        .NUM_PORT (NUM_PD),
        .PORT_MASK(BRIDGE_PD[b][NUM_PD-1:0])
    ) u_combiner (
        .aon_clk_i     (aon_clk_i),
        .aon_rst_ni    (aon_rst_n),
        .ctl_qreqn_i   (cmb_qreqn[b]),
        .ctl_qacceptn_o(cmb_qacceptn[b]),
        .ctl_qdeny_o   (cmb_qdeny[b]),
        .ctl_qactive_o (cmb_qactive[b]),
        .dev_qreqn_o   (brg_qreqn_o[b]),
        .dev_qacceptn_i(brg_qacceptn_i[b]),
        .dev_qdeny_i   (brg_qdeny_i[b]),
        .dev_qactive_i (brg_qactive_i[b])
    );
  end

  // ----------------------------------------------------------------------------------------------
  // Inrush arbiter
  // ----------------------------------------------------------------------------------------------
  arp_inrush_arb #(
      .NUM_PD(NUM_PD)
  ) u_inrush (
      .aon_clk_i   (aon_clk_i),
      .aon_rst_ni  (aon_rst_n),
      .req_i       (arb_req),
      .gnt_o       (arb_gnt),
      .lgc_weight_i(lgc_weight),
      .ram_weight_i(ram_weight),
      .lat_crit_i  (lat_crit),
      .budget_i    (inrush_budget),
      .age_i       (inrush_age),
      .in_use_o    (inrush_in_use),
      .cfg_err_o   (inrush_cfg_err)
  );

  // ----------------------------------------------------------------------------------------------
  // Clock controller and one clock generator per gated clock
  // ----------------------------------------------------------------------------------------------
  arp_clk_ctrl #(
      .NUM_PD  (NUM_PD),
      .NUM_CLK (NUM_CLK),
      .NUM_PLL (NUM_PLL),
      .NUM_DVFS(NUM_DVFS),
      .CLK_PD  (CLK_PD),
      .CLK_DVFS(CLK_DVFS),
      .DVFS_PLL(DVFS_PLL)
  ) u_clk_ctrl (
      .aon_clk_i         (aon_clk_i),
      .aon_rst_ni        (aon_rst_n),
      .cfg_i             (clk_cfg),
      .sts_o             (clk_sts),
      .ack_timeout_i     (ack_timeout),
      .dom_req_i         (clk_dom_req),
      .dom_rsp_o         (clk_dom_rsp),
      .dvfs_div_req_i    (dvfs_div_req),
      .dvfs_div_m1_i     (dvfs_div_m1),
      .dvfs_div_ack_o    (dvfs_div_ack),
      .pll_fallback_req_i(pll_fallback_req),
      .pll_fallback_ack_o(pll_fallback_ack),
      .qreqn_o           (clk_qreqn_o),
      .qacceptn_i        (clk_qacceptn_i),
      .qdeny_i           (clk_qdeny_i),
      .qactive_i         (clk_qactive_i),
      .gen_ctl_o         (gen_ctl),
      .gen_sts_i         (gen_sts)
  );

  for (genvar c = 0; c < NUM_CLK; c++) begin : g_clk
    // The droop throttle of the clock's DVFS domain (none for a clock of no DVFS domain)
    localparam int unsigned DVFS_OF_C = 32'(CLK_DVFS[c]);
    logic c_droop;
    logic c_thr_en;
    logic c_thr_hold;

    if (DVFS_OF_C < NUM_DVFS) begin : g_thr
      assign c_droop    = droop_i[DVFS_OF_C];
      assign c_thr_en   = droop_en[DVFS_OF_C];
      assign c_thr_hold = droop_hold[DVFS_OF_C];
    end else begin : g_no_thr
      assign c_droop    = 1'b0;
      assign c_thr_en   = 1'b0;
      assign c_thr_hold = 1'b0;
    end

    arp_clk_gen #(
        .NUM_SRC(NUM_SRC)
    ) u_clk_gen (
        .aon_clk_i    (aon_clk_i),
        .aon_rst_ni   (aon_rst_n),
        .src_clk_i    (src_clk),
        .dft_test_en_i(dft_test_en_i),
        .ctl_i        (gen_ctl[c]),
        .sts_o        (gen_sts[c]),
        .qacceptn_i   (clk_qacceptn_i[c]),
        .droop_i      (c_droop),
        .thr_en_i     (c_thr_en),
        .thr_hold_i   (c_thr_hold),
        .clk_o        (gclk_o[c]),
        .clk_free_o   (clk_free[c])
    );
  end

  // ----------------------------------------------------------------------------------------------
  // Reset controller
  // ----------------------------------------------------------------------------------------------
  for (genvar r = 0; r < NUM_RST; r++) begin : g_rst_clk
    localparam int unsigned TGT_CLK = 32'(RST_CLK[r]);
    assign rst_tgt_clk[r] = clk_free[TGT_CLK];
  end

  arp_rst_ctrl #(
      .NUM_PD (NUM_PD),
      .NUM_RST(NUM_RST),
      .RST_PD (RST_PD)
  ) u_rst_ctrl (
      .aon_clk_i     (aon_clk_i),
      .aon_rst_ni    (aon_rst_n),
      .por_ni        (por_ni),
      .test_en_i     (dft_test_en_i),
      .warm_rst_ni   (warm_rst_ni),
      .wdog_rst_ni   (wdog_rst_ni),
      .sys_rst_req_i (sys_rst_req),
      .thermal_trip_i(thermal_trip),
      .cfg_i         (rst_cfg),
      .released_o    (rst_released),
      .reason_o      (rst_reason),
      .pd_rst_req_i  (pd_rst_req),
      .pd_rst_ack_o  (pd_rst_ack),
      .tgt_clk_i     (rst_tgt_clk),
      .rst_no        (rst_no)
  );

  // ----------------------------------------------------------------------------------------------
  // PLL manager and its register file
  // ----------------------------------------------------------------------------------------------
  arp_pll_regs #(
      .NUM_PLL(NUM_PLL)
  ) u_pll_regs (
      .aon_clk_i (aon_clk_i),
      .aon_rst_ni(aon_rst_n),
      .sub_req_i (sub_req[RANGE_PLL]),
      .sub_rsp_o (sub_rsp[RANGE_PLL]),
      .timing_o  (pll_timing),
      .sw_req_o  (pll_sw_req),
      .loss_clr_o(pll_loss_clr),
      .sts_i     (pll_sts),
      .evt_i     (pll_evt)
  );

  // Relock requests: PLL p takes the request of the DVFS domain that uses it (at most one, by
  // the elaboration check); a PLL that no DVFS domain uses has its request low.
  always_comb begin : p_pll_cfg_req
    pll_cfg_req = '0;
    for (int unsigned k = 0; k < NUM_DVFS; k++) begin
      pll_cfg_req[DVFS_PLL[k]] = dvfs_pll_req[k];
    end
  end

  arp_pll_mgr #(
      .NUM_PLL(NUM_PLL)
  ) u_pll_mgr (
      .aon_clk_i  (aon_clk_i),
      .aon_rst_ni (aon_rst_n),
      .timing_i   (pll_timing),
      .sw_req_i   (pll_sw_req),
      .loss_clr_i (pll_loss_clr),
      .sts_o      (pll_sts),
      .evt_o      (pll_evt),
      .cfg_req_i  (pll_cfg_req),
      .cfg_rsp_o  (pll_cfg_rsp),
      .cfg_cur_o  (pll_cfg_cur),
      .fb_req_o   (pll_fallback_req),
      .fb_ack_i   (pll_fallback_ack),
      .pll_en_o   (pll_en_o),
      .pll_cfg_o  (pll_cfg_o),
      .pll_lock_i (pll_lock_i),
      // Clock monitors: a fault taken as a lock loss, the judged level of each PLL
      .mon_fault_i(pll_mon_fault),
      .judged_o   (pll_judged)
  );

  // ----------------------------------------------------------------------------------------------
  // Clock frequency monitors (range 14): one per PLL output, one for the reference clock
  // ----------------------------------------------------------------------------------------------
  arp_clkmon_regs #(
      .NUM_PLL(NUM_PLL)
  ) u_clkmon_regs (
      .aon_clk_i (aon_clk_i),
      .aon_rst_ni(aon_rst_n),
      .sub_req_i (sub_req[RANGE_CLKMON]),
      .sub_rsp_o (unit_rsp[RANGE_CLKMON]),
      .cfg_o     (cm_cfg),
      .sts_i     (cm_sts),
      .evt_i     (cm_evt)
  );

  for (genvar p = 0; p < NUM_PLL; p++) begin : g_clk_mon
    arp_clk_mon #(
        .HAS_FB(1'b1)
    ) u_clk_mon (
        .aon_clk_i    (aon_clk_i),
        .aon_rst_ni   (aon_rst_n),
        .mon_clk_i    (pll_clk_i[p]),
        .dft_test_en_i(dft_test_en_i),
        .cfg_i        (cm_cfg[p]),
        .sts_o        (cm_sts[p]),
        .evt_o        (cm_evt[p]),
        .judged_i     (pll_judged[p]),
        .mon_fault_o  (pll_mon_fault[p])
    );
  end

  // The reference clock's monitor is always judged and reports only (no fallback)
  arp_clk_mon #(
      .HAS_FB(1'b0)
  ) u_ref_clk_mon (
      .aon_clk_i    (aon_clk_i),
      .aon_rst_ni   (aon_rst_n),
      .mon_clk_i    (ref_clk_i),
      .dft_test_en_i(dft_test_en_i),
      .cfg_i        (cm_cfg[NUM_PLL]),
      .sts_o        (cm_sts[NUM_PLL]),
      .evt_o        (cm_evt[NUM_PLL]),
      .judged_i     (1'b1),
      .mon_fault_o  (cm_ref_mon_fault)
  );

  // ----------------------------------------------------------------------------------------------
  // DVFS controllers, one per DVFS domain, and their register file
  // ----------------------------------------------------------------------------------------------
  arp_dvfs_regs #(
      .NUM_DVFS(NUM_DVFS),
      .NUM_OPP (NUM_OPP)
  ) u_dvfs_regs (
      .aon_clk_i    (aon_clk_i),
      .aon_rst_ni   (aon_rst_n),
      .sub_req_i    (sub_req[RANGE_DVFS]),
      .sub_rsp_o    (sub_rsp[RANGE_DVFS]),
      .opp_o        (dvfs_opp),
      .opp_wr_o     (dvfs_opp_wr),
      .timing_o     (dvfs_timing),
      .req_valid_o  (dvfs_req_valid),
      .req_opp_o    (dvfs_req_opp),
      .fault_clr_o  (dvfs_fault_clr),
      .sts_i        (dvfs_sts),
      .evt_i        (dvfs_evt),
      .droop_cfg_o  (droop_cfg),
      .droop_start_i(droop_start),
      .droop_cnt_i  (droop_cnt)
  );

  for (genvar k = 0; k < NUM_DVFS; k++) begin : g_dvfs
    localparam int unsigned PLL_OF_K = 32'(DVFS_PLL[k]);

    logic     [NUM_OPP-1:0][VCODE_W-1:0] opp_vcode;  // OPP_i voltage codes (AVS base codes)
    logic     [NUM_OPP-1:0][VCODE_W-1:0] vcode_eff;  // the AVS unit's effective codes
    arp_opp_t [NUM_OPP-1:0]              opp_eff;  // the controller's table
    logic                                avs_req;
    logic                                avs_ack;
    logic                                settled;
    logic                                sw_req_v;  // software or system state table request
    logic     [  OPP_W-1:0]              sw_req_opp;

    // The system controller's request of a row's point enters by the software request's path;
    // in a cycle with both, the row's point is taken and the software request follows it
    arp_dvfs_req_merge u_req_merge (
        .aon_clk_i  (aon_clk_i),
        .aon_rst_ni (aon_rst_n),
        .sys_valid_i(sys_dvfs_v[k]),
        .sys_opp_i  (sys_dvfs_opp[k]),
        .sw_valid_i (dvfs_req_valid[k]),
        .sw_opp_i   (dvfs_req_opp[k]),
        .req_valid_o(sw_req_v),
        .req_opp_o  (sw_req_opp)
    );

    // The controller's table: PLL setting and ratio of OPP_i, voltage code the AVS unit's
    // effective code (the OPP_i code while the AVS registers keep their reset values).
    always_comb begin : p_opp_eff
      for (int unsigned i = 0; i < NUM_OPP; i++) begin
        opp_vcode[i]     = dvfs_opp[k][i].vcode;
        opp_eff[i]       = dvfs_opp[k][i];
        opp_eff[i].vcode = vcode_eff[i];
      end
    end

    arp_dvfs #(
        .NUM_OPP(NUM_OPP)
    ) u_dvfs (
        .aon_clk_i    (aon_clk_i),
        .aon_rst_ni   (aon_rst_n),
        .opp_i        (opp_eff),
        .timing_i     (dvfs_timing[k]),
        .req_valid_i  (dvfs_req_v_gov[k]),
        .req_opp_i    (dvfs_req_opp_gov[k]),
        .fault_clr_i  (dvfs_fault_clr[k]),
        .sts_o        (dvfs_sts[k]),
        .evt_o        (dvfs_evt[k]),
        .avs_req_i    (avs_req),
        .avs_ack_o    (avs_ack),
        .settled_o    (settled),
        .cap_i        (dvfs_cap[k]),
        .emerg_i      (emerg),
        .emg_done_o   (dvfs_emg_done[k]),
        .pll_req_o    (dvfs_pll_req[k]),
        .pll_rsp_i    (pll_cfg_rsp[PLL_OF_K]),
        .pll_cfg_cur_i(pll_cfg_cur[PLL_OF_K]),
        .div_req_o    (dvfs_div_req[k]),
        .div_m1_o     (dvfs_div_m1[k]),
        .div_ack_i    (dvfs_div_ack[k]),
        .vreg_req_o   (vreg_req_o[k]),
        .vreg_code_o  (vreg_code_o[k]),
        .vreg_ack_i   (vreg_ack_i[k]),
        .throttle_i   (droop_hold[k])
    );

    arp_droop u_droop (
        .aon_clk_i (aon_clk_i),
        .aon_rst_ni(aon_rst_n),
        .droop_i   (droop_i[k]),
        .cfg_i     (droop_cfg[k]),
        .en_o      (droop_en[k]),
        .hold_o    (droop_hold[k]),
        .start_o   (droop_start[k]),
        .count_o   (droop_cnt[k])
    );

    arp_avs #(
        .NUM_OPP (NUM_OPP),
        .NUM_ROSC(NUM_ROSC)
    ) u_avs (
        .aon_clk_i  (aon_clk_i),
        .aon_rst_ni (aon_rst_n),
        .en_i       (avs_en[k]),
        .up_step_i  (avs_up_step[k]),
        .mon_en_i   (avs_mon_en[k]),
        .fail_clr_i (avs_fail_clr[k]),
        .timing_i   (avs_timing[k]),
        .ent_i      (avs_ent[k]),
        .ofs_i      (avs_ofs[k]),
        .tab_wr_i   (avs_tab_wr[k]),
        .ofs_wr_o   (avs_ofs_wr[k]),
        .sts_o      (avs_sts[k]),
        .cnt_o      (avs_cnt[k]),
        .evt_o      (avs_evt[k]),
        .base_i     (opp_vcode),
        .base_wr_i  (dvfs_opp_wr[k]),
        .vcode_eff_o(vcode_eff),
        .avs_req_o  (avs_req),
        .avs_ack_i  (avs_ack),
        .settled_i  (settled),
        .tgt_i      (dvfs_sts[k].tgt_opp),
        .rosc_req_o (rosc_req_o[k]),
        .rosc_ack_i (rosc_ack_i[k]),
        .rosc_cnt_i (rosc_cnt_i[k])
    );

    arp_dvfs_gov #(
        .NUM_OPP (NUM_OPP),
        .NUM_BUSY(NUM_BUSY)
    ) u_gov (
        .aon_clk_i     (aon_clk_i),
        .aon_rst_ni    (aon_rst_n),
        .cfg_i         (gov_cfg[k]),
        .restart_i     (gov_restart[k]),
        .dec_clr_i     (gov_dec_clr[k]),
        .sts_o         (gov_sts[k]),
        .busy_cnt_o    (gov_busy_cnt[k]),
        .up_decs_o     (gov_up_decs[k]),
        .down_decs_o   (gov_down_decs[k]),
        .evt_req_o     (gov_evt_req[k]),
        .sw_req_valid_i(sw_req_v),
        .sw_req_opp_i  (sw_req_opp),
        .req_valid_o   (dvfs_req_v_gov[k]),
        .req_opp_o     (dvfs_req_opp_gov[k]),
        .cur_opp_i     (dvfs_sts[k].req_opp),
        .fault_i       (dvfs_sts[k].fault),
        .busy_i        (busy_i[k])
    );
  end

  // ----------------------------------------------------------------------------------------------
  // Register files of the AVS units and the governors
  // ----------------------------------------------------------------------------------------------
  arp_avs_regs #(
      .NUM_DVFS(NUM_DVFS),
      .NUM_OPP (NUM_OPP),
      .NUM_ROSC(NUM_ROSC)
  ) u_avs_regs (
      .aon_clk_i (aon_clk_i),
      .aon_rst_ni(aon_rst_n),
      .sub_req_i (sub_req[RANGE_AVS]),
      .sub_rsp_o (sub_rsp[RANGE_AVS]),
      .en_o      (avs_en),
      .up_step_o (avs_up_step),
      .mon_en_o  (avs_mon_en),
      .fail_clr_o(avs_fail_clr),
      .timing_o  (avs_timing),
      .ent_o     (avs_ent),
      .ofs_o     (avs_ofs),
      .tab_wr_o  (avs_tab_wr),
      .ofs_wr_i  (avs_ofs_wr),
      .sts_i     (avs_sts),
      .cnt_i     (avs_cnt),
      .evt_i     (avs_evt)
  );

  arp_dvfs_gov_regs #(
      .NUM_DVFS(NUM_DVFS),
      .NUM_OPP (NUM_OPP)
  ) u_gov_regs (
      .aon_clk_i  (aon_clk_i),
      .aon_rst_ni (aon_rst_n),
      .sub_req_i  (sub_req[RANGE_GOV]),
      .sub_rsp_o  (sub_rsp[RANGE_GOV]),
      .cfg_o      (gov_cfg),
      .restart_o  (gov_restart),
      .dec_clr_o  (gov_dec_clr),
      .sts_i      (gov_sts),
      .busy_cnt_i (gov_busy_cnt),
      .up_decs_i  (gov_up_decs),
      .down_decs_i(gov_down_decs),
      .evt_req_i  (gov_evt_req)
  );

  // ----------------------------------------------------------------------------------------------
  // Thermal manager and its register file
  // ----------------------------------------------------------------------------------------------
  arp_therm_regs #(
      .NUM_SENSOR(NUM_SENSOR),
      .NUM_DVFS  (NUM_DVFS),
      .NUM_PD    (NUM_PD),
      .NUM_OPP   (NUM_OPP)
  ) u_therm_regs (
      .aon_clk_i   (aon_clk_i),
      .aon_rst_ni  (aon_rst_n),
      .sub_req_i   (sub_req[RANGE_THERM]),
      .sub_rsp_o   (sub_rsp[RANGE_THERM]),
      .ts_en_o     (ts_en),
      .avg_k_o     (ts_avg_k),
      .ts_timing_o (ts_timing),
      .ts_thr_o    (ts_thr),
      .cap_map_o   (th_cap_map),
      .cap_cfg_o   (th_cap_cfg),
      .emg_mask_o  (emg_mask),
      .emg_timing_o(emg_timing),
      .emg_trig_o  (emg_trig),
      .ts_sts_i    (ts_sts),
      .ts_evt_i    (ts_evt),
      .crit_seen_i (ts_crit_seen),
      .emg_sts_i   (emg_sts),
      .emg_evt_i   (emg_evt)
  );

  // A domain is settled OFF when its status shows OFF, no transition in progress, no FAULT, and
  // its effective target OFF: the policy unit shows that it has the OFF request, and from then
  // on starts no transition (the emergency OFF is above every other target), so the status
  // cannot be one taken before a start that the request did not prevent.
  always_comb begin : p_pd_off
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      pd_off[d] = (pd_sts[d].cur_mode == MODE_OFF) && !pd_sts[d].busy && !pd_sts[d].fault &&
          (pd_sts[d].tgt_mode == MODE_OFF);
    end
  end

  arp_thermal #(
      .NUM_SENSOR(NUM_SENSOR),
      .NUM_DVFS  (NUM_DVFS),
      .NUM_PD    (NUM_PD),
      .NUM_OPP   (NUM_OPP)
  ) u_thermal (
      .aon_clk_i   (aon_clk_i),
      .aon_rst_ni  (aon_rst_n),
      .ts_en_i     (ts_en),
      .avg_k_i     (ts_avg_k),
      .ts_timing_i (ts_timing),
      .ts_thr_i    (ts_thr),
      .cap_map_i   (th_cap_map),
      .cap_cfg_i   (th_cap_cfg),
      .emg_mask_i  (emg_mask),
      .emg_timing_i(emg_timing),
      .emg_trig_i  (emg_trig),
      .ts_sts_o    (ts_sts),
      .ts_evt_o    (ts_evt),
      .crit_seen_o (ts_crit_seen),
      .emg_sts_o   (emg_sts),
      .emg_evt_o   (emg_evt),
      .cap_o       (th_cap),
      .emerg_o     (emerg),
      .emg_done_i  (dvfs_emg_done),
      .emg_pd_o    (emg_pd),
      .pd_off_i    (pd_off),
      .trip_o      (thermal_trip),
      .ts_req_o    (ts_req_o),
      .ts_ack_i    (ts_ack_i),
      .ts_data_i   (ts_data_i),
      .thermtrip_o (thermtrip_o)
  );

  // ----------------------------------------------------------------------------------------------
  // Cluster idle units, one per cluster, and their register file
  // ----------------------------------------------------------------------------------------------
  // Per cluster: configuration, status and events; its hold, idle mode and one-hot cluster
  // domain.
  arp_cl_cfg_t [NUM_CLUSTER-1:0]             cl_cfg;
  logic        [NUM_CLUSTER-1:0]             cl_shared;
  arp_cl_sts_t [NUM_CLUSTER-1:0]             cl_sts;
  arp_cl_evt_t [NUM_CLUSTER-1:0]             cl_evt;
  logic        [NUM_CLUSTER-1:0]             cl_ns;  // attribute of each cluster
  logic        [NUM_CLUSTER-1:0]             cl_ns_next;
  logic        [NUM_CLUSTER-1:0]             cl_hold;
  arp_mode_e   [NUM_CLUSTER-1:0]             cl_hold_mode;
  logic        [NUM_CLUSTER-1:0][NUM_PD-1:0] cl_hold_dom;

  arp_cluster_regs #(
      .NUM_PD     (NUM_PD),
      .NUM_CLUSTER(NUM_CLUSTER)
  ) u_cluster_regs (
      .aon_clk_i   (aon_clk_i),
      .aon_rst_ni  (aon_rst_n),
      .sub_req_i   (sub_req[RANGE_CLUSTER]),
      .sub_rsp_o   (sub_rsp[RANGE_CLUSTER]),
      .cfg_o       (cl_cfg),
      .shared_o    (cl_shared),
      .sts_i       (cl_sts),
      .evt_i       (cl_evt),
      .pd_ns_i     (sec_attr.pd_ns),
      .pd_ns_next_i(sec_attr_next.pd_ns),
      .ns_o        (cl_ns),
      .ns_next_o   (cl_ns_next)
  );

  // Instance attributes of the unit ranges, in effect and at the end of this cycle: each cluster
  // takes its cluster domain's, each wake-up timer comparator its SEC_WKUP_NS bit (so a change
  // moves a pending WKUP bit in the cycle it takes effect); no other range has instances with an
  // attribute of its own
  for (genvar r = 0; r < NUM_RANGE; r++) begin : g_range_ns
    if (r == RANGE_CLUSTER) begin : g_cluster
      assign range_ns[r]      = INST_W'(cl_ns);
      assign range_ns_next[r] = INST_W'(cl_ns_next);
    end else if (r == RANGE_WKUP) begin : g_wkup
      assign range_ns[r]      = INST_W'(wkup_ns);
      assign range_ns_next[r] = INST_W'(wkup_ns_next);
    end else if (r == RANGE_CLKMON) begin : g_clkmon
      // Clock monitor p follows PLL p; the reference clock's monitor (NUM_PLL) is secure
      assign range_ns[r]      = INST_W'(sec_attr.pll_ns[NUM_PLL-1:0]);
      assign range_ns_next[r] = INST_W'(sec_attr_next.pll_ns[NUM_PLL-1:0]);
    end else begin : g_none
      assign range_ns[r]      = '0;
      assign range_ns_next[r] = '0;
    end
  end

  for (genvar k = 0; k < NUM_CLUSTER; k++) begin : g_cluster
    arp_cluster #(
        .NUM_PD    (NUM_PD),
        .NUM_MEMBER(NUM_MEMBER)
    ) u_cluster (
        .aon_clk_i  (aon_clk_i),
        .aon_rst_ni (aon_rst_n),
        .cfg_i      (cl_cfg[k]),
        .shared_i   (cl_shared[k]),
        .need_on_i  (need_on),
        .pd_sts_i   (pd_sts),
        .pd_evt_i   (pd_evt),
        .dep_row_i  (dep_row),
        .hold_o     (cl_hold[k]),
        .hold_mode_o(cl_hold_mode[k]),
        .hold_dom_o (cl_hold_dom[k]),
        .sts_o      (cl_sts[k]),
        .evt_o      (cl_evt[k])
    );
  end

  // Hold of each domain: the cluster that names it as its cluster domain (at most one: a domain
  // named by two enabled clusters is a configuration error of both, which drops their holds).
  always_comb begin : p_clu_hold
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      clu_hold[d] = 1'b0;
      clu_mode[d] = MODE_OFF;
      for (int unsigned k = 0; k < NUM_CLUSTER; k++) begin
        if (cl_hold[k] && cl_hold_dom[k][d]) begin
          clu_hold[d] = 1'b1;
          clu_mode[d] = arp_mode_e'(clu_mode[d] | cl_hold_mode[k]);
        end
      end
    end
  end

  for (genvar d = 0; d < NUM_PD; d++) begin : g_chk_clu_hold
    logic [NUM_CLUSTER-1:0] holders;
    for (genvar k = 0; k < NUM_CLUSTER; k++) begin : g_holder
      assign holders[k] = cl_hold[k] && cl_hold_dom[k][d];
    end
    `ARP_ASSERT_EXPR(a_one_holder, `ARP_ONEHOT0(holders), aon_clk_i, aon_rst_n)
  end

  // ----------------------------------------------------------------------------------------------
  // Energy unit: counters, budget throttling, and the cap of each DVFS controller (the lower of
  // the thermal cap and the throttle cap)
  // ----------------------------------------------------------------------------------------------
  arp_energy #(
      .NUM_PD  (NUM_PD),
      .NUM_DVFS(NUM_DVFS),
      .NUM_OPP (NUM_OPP),
      .NUM_CLK (NUM_CLK),
      .CLK_PD  (CLK_PD),
      .CLK_DVFS(CLK_DVFS)
  ) u_energy (
      .aon_clk_i (aon_clk_i),
      .aon_rst_ni(aon_rst_n),
      .sub_req_i (sub_req[RANGE_ENERGY2:RANGE_ENERGY]),
      .sub_rsp_o (sub_rsp[RANGE_ENERGY2:RANGE_ENERGY]),
      .pd_sts_i  (pd_sts),
      .dvfs_sts_i(dvfs_sts),
      .req_opp_i (dvfs_req_cur),
      .th_cap_i  (th_cap),
      .cap_o     (dvfs_cap)
  );

  // Each DVFS controller's requested index (before any cap) for the throttle's lowering.
  for (genvar k = 0; k < NUM_DVFS; k++) begin : g_req_cur
    assign dvfs_req_cur[k] = dvfs_sts[k].req_opp;
  end

  // ----------------------------------------------------------------------------------------------
  // Wake-up timer: timestamp, comparators, wake pulses into each policy unit's wake input
  // ----------------------------------------------------------------------------------------------
  arp_wkup_cfg_t [NUM_WKUP_CMP-1:0] wkup_cfg;
  arp_wkup_upd_t [NUM_WKUP_CMP-1:0] wkup_upd;
  logic          [ WKUP_HALF_W-1:0] wkup_ts_lo;
  logic          [ WKUP_HALF_W-1:0] wkup_ts_hi;
  logic          [NUM_WKUP_CMP-1:0] wkup_match;
  logic          [NUM_WKUP_CMP-1:0] wkup_late;

  arp_wkup_timer #(
      .NUM_WKUP_CMP(NUM_WKUP_CMP),
      .NUM_PD      (NUM_PD)
  ) u_wkup (
      .aon_clk_i   (aon_clk_i),
      .aon_rst_ni  (aon_rst_n),
      .cfg_i       (wkup_cfg),
      .upd_o       (wkup_upd),
      .ts_lo_o     (wkup_ts_lo),
      .ts_hi_o     (wkup_ts_hi),
      .pd_ns_i     (sec_attr.pd_ns[NUM_PD-1:0]),
      // The match pulses are the timer range's events and a wake source of the system
      // power-state controller.
      .wkup_match_o(wkup_match),
      .late_o      (wkup_late),
      .wake_o      (wkup_wake)
  );

  arp_wkup_regs #(
      .NUM_WKUP_CMP(NUM_WKUP_CMP),
      .NUM_PD      (NUM_PD)
  ) u_wkup_regs (
      .aon_clk_i (aon_clk_i),
      .aon_rst_ni(aon_rst_n),
      .sub_req_i (sub_req[RANGE_WKUP]),
      .sub_rsp_o (unit_rsp[RANGE_WKUP]),
      .cmp_ns_i  (wkup_ns),
      .cfg_o     (wkup_cfg),
      .upd_i     (wkup_upd),
      .ts_lo_i   (wkup_ts_lo),
      .ts_hi_i   (wkup_ts_hi),
      .match_i   (wkup_match),
      .late_i    (wkup_late)
  );

  // Each comparator's attribute is SEC_WKUP_NS bit j of the security range (wkup_ns, from the
  // register block): the timer range's instance attribute (g_range_ns above) for the access check
  // and the WKUP interrupt's bank.

  // ----------------------------------------------------------------------------------------------
  // System power-state controller and its register file
  // ----------------------------------------------------------------------------------------------
  arp_sys_cfg_t                   sys_cfg;
  arp_sys_row_t [NUM_SYS_ROW-1:0] sys_row;
  arp_sys_cmd_t                   sys_cmd;
  arp_sys_sts_t                   sys_sts;
  arp_sys_evt_t                   sys_evt;

  arp_sys_regs #(
      .NUM_PD      (NUM_PD),
      .NUM_DVFS    (NUM_DVFS),
      .NUM_WAKE    (NUM_WAKE),
      .NUM_WKUP_CMP(NUM_WKUP_CMP),
      .NUM_SYS_ROW (NUM_SYS_ROW)
  ) u_sys_regs (
      .aon_clk_i (aon_clk_i),
      .aon_rst_ni(aon_rst_n),
      .sub_req_i (sub_req[RANGE_SYS]),
      .sub_rsp_o (unit_rsp[RANGE_SYS]),
      .cfg_o     (sys_cfg),
      .row_o     (sys_row),
      .cmd_o     (sys_cmd),
      .sts_i     (sys_sts),
      .evt_i     (sys_evt)
  );

  arp_sys_state #(
      .NUM_PD      (NUM_PD),
      .NUM_DVFS    (NUM_DVFS),
      .NUM_OPP     (NUM_OPP),
      .NUM_WAKE    (NUM_WAKE),
      .NUM_WKUP_CMP(NUM_WKUP_CMP),
      .NUM_SYS_ROW (NUM_SYS_ROW)
  ) u_sys_state (
      .aon_clk_i       (aon_clk_i),
      .aon_rst_ni      (aon_rst_n),
      .cfg_i           (sys_cfg),
      .row_i           (sys_row),
      .cmd_i           (sys_cmd),
      .sts_o           (sys_sts),
      .evt_o           (sys_evt),
      .sleep_req_i     (sys_sleep_req_i),
      .sleep_ack_o     (sys_sleep_ack_o),
      .wake_sync_i     (wake_sync),
      .wkup_match_i    (wkup_match),
      .irq_s_i         (irq_s_o),
      .irq_ns_i        (irq_ns_o),
      .pd_sts_i        (pd_sts),
      .sys_drop_i      (sys_drop),
      .sys_tgt_o       (sys_tgt),
      .emerg_off_i     (emg_pd.off[NUM_PD-1:0]),
      .frozen_i        (emg_pd.frozen),
      .dvfs_req_valid_o(sys_dvfs_v),
      .dvfs_req_opp_o  (sys_dvfs_opp)
  );

  // ----------------------------------------------------------------------------------------------
  // Debug power requests and their register file
  // ----------------------------------------------------------------------------------------------
  arp_dbg #(
      .NUM_PD(NUM_PD)
  ) u_dbg (
      .aon_clk_i  (aon_clk_i),
      .aon_rst_ni (aon_rst_n),
      .sub_req_i  (sub_req[RANGE_DBG]),
      .sub_rsp_o  (unit_rsp[RANGE_DBG]),
      .req_i      (dbg_pwrup_req_i),
      .ack_o      (dbg_pwrup_ack_o),
      .pd_sts_i   (pd_sts),
      .hold_o     (dbg_hold),
      .emerg_off_i(emg_pd.off[NUM_PD-1:0])
  );

  // ----------------------------------------------------------------------------------------------
  // Statistics unit (range 12): every policy unit's status and result pulses
  // ----------------------------------------------------------------------------------------------
  arp_stats #(
      .NUM_PD(NUM_PD)
  ) u_stats (
      .aon_clk_i (aon_clk_i),
      .aon_rst_ni(aon_rst_n),
      .sub_req_i (sub_req[RANGE_STATS]),
      .sub_rsp_o (unit_rsp[RANGE_STATS]),
      .pd_sts_i  (pd_sts),
      .pd_evt_i  (pd_evt)
  );

  // ----------------------------------------------------------------------------------------------
  // Transition trace buffer (range 13): the units' events and status, the timestamp's low word.
  // Type 11: a clock monitor's fault pulses with its status count of that cycle (the faulting
  // window's); type 12: a droop throttle start with the throttle count that includes it.
  // ----------------------------------------------------------------------------------------------
  logic [   NUM_PLL:0]                              trace_clkmon_evt;
  logic [   NUM_PLL:0][arp_trace_pkg::TR_PAY_W-1:0] trace_clkmon_info;
  logic [NUM_DVFS-1:0]                              trace_droop_evt;
  logic [NUM_DVFS-1:0][arp_trace_pkg::TR_PAY_W-1:0] trace_droop_info;

  always_comb begin
    for (int unsigned m = 0; m <= NUM_PLL; m++) begin
      trace_clkmon_evt[m]  = cm_evt[m].range || cm_evt[m].no_edge;
      trace_clkmon_info[m] = {cm_evt[m].no_edge, cm_evt[m].range, cm_sts[m].count};
    end
    for (int unsigned k = 0; k < NUM_DVFS; k++) begin
      trace_droop_evt[k]  = droop_start[k];
      trace_droop_info[k] = arp_trace_pkg::TR_PAY_W'(droop_cnt[k][15:0]);
    end
  end

  arp_trace #(
      .NUM_PD    (NUM_PD),
      .NUM_DVFS  (NUM_DVFS),
      .NUM_PLL   (NUM_PLL),
      .NUM_SENSOR(NUM_SENSOR),
      .DEPTH     (TRACE_DEPTH)
  ) u_trace (
      .aon_clk_i    (aon_clk_i),
      .aon_rst_ni   (aon_rst_n),
      .sub_req_i    (sub_req[RANGE_TRACE]),
      .sub_rsp_o    (unit_rsp[RANGE_TRACE]),
      .ts_lo_i      (wkup_ts_lo),
      .pd_sts_i     (pd_sts),
      .pd_evt_i     (pd_evt),
      .dvfs_sts_i   (dvfs_sts),
      .dvfs_evt_i   (dvfs_evt),
      .pll_sts_i    (pll_sts),
      .pll_evt_i    (pll_evt),
      .ts_sts_i     (ts_sts),
      .ts_evt_i     (ts_evt),
      .emg_sts_i    (emg_sts),
      .emg_evt_i    (emg_evt),
      .sys_sts_i    (sys_sts),
      .sys_evt_i    (sys_evt),
      .viol_i       (sec_viol),
      .viol_addr_i  (sec_viol_addr),
      .viol_write_i (sec_viol_write),
      .clkmon_evt_i (trace_clkmon_evt),
      .clkmon_info_i(trace_clkmon_info),
      .droop_evt_i  (trace_droop_evt),
      .droop_info_i (trace_droop_info)
  );

  // Release acknowledges of the block's own reset synchronizers: nothing waits for them. The
  // emergency request's bits past NUM_PD belong to no domain.
  logic unused_sigs;
  assign unused_sigs = ^{aon_rst_rel, apb_rst_rel, emg_pd.off, sec_attr, sec_attr_next, unit_rsp};
  // The reference clock's monitor has no fallback output in use
  logic unused_clkmon;
  assign unused_clkmon = cm_ref_mon_fault;

endmodule
