// Gate-level bench of the Bring-up configuration (Icarus Verilog, ASAP7 standard-cell models).
// Function : runs the synthesized netlist of arp_pmu_bringup from an all-X state. Every flop and
//            latch of the netlist starts unknown; the pins are driven from time zero. Checks:
//            (1) with por_ni and presetn_i low, every control output equals its reset value of
//            the specification's top-level port table; (2) from the release of both resets on,
//            no output bit is unknown on any aon_clk edge until the end; (3) one top-level
//            directed test: identification and configuration registers, an IRQ_EN write and
//            read back, an unmapped access with PSLVERR, then power domain 0 OFF -> ON -> OFF
//            with the step order of the specification's power sequences checked at the pins
//            and the domain's pins, status and reset status checked after each request.
// Latency  : models answer a few ns after each request (asynchronous to every clock).
// Handshake: APB4 requester in apb_clk; four-phase models for switch segments, Q-Channel and
//            P-Channel devices, bridges, clock Q-Channels, regulator, sensors and ring-oscillator
//            monitors; busy levels, system sleep and debug power-up requests held inactive.
// Result   : prints "arp_gate_tb: PASS" or "arp_gate_tb: FAIL" with each error and ends with
//            $finish; a run that does not reach the end (time-out) prints FAIL.
`timescale 1ns / 1ps

module arp_gate_tb;

  // ---------------------------------------------------------------------------------------------
  // Bring-up configuration (the specification's configuration table) and figures the checks use
  // ---------------------------------------------------------------------------------------------
  localparam int NUM_PD = 3;
  localparam int NUM_SLOT = 2;
  localparam int NUM_CLK = 8;
  localparam int NUM_PLL = 2;
  localparam int NUM_DVFS = 1;
  localparam int NUM_SENSOR = 2;
  localparam int NUM_RST = 4;
  localparam int NUM_LGC_SEG = 2;
  localparam int NUM_RAM_SEG = 1;
  localparam int NUM_BRIDGE = 2;
  localparam int NUM_WAKE = 4;
  localparam int NUM_ROSC = 1;
  localparam int NUM_BUSY = 2;
  localparam int ROSC_CNT_W = 16;
  localparam int QDEPTH = 2;
  localparam int NDEV = NUM_PD * NUM_SLOT;

  // Clock periods (ns): aon_clk 200 MHz, apb_clk 400 MHz, sources 625 MHz
  localparam real AON_HALF = 2.5;
  localparam real APB_HALF = 1.25;
  localparam real SRC_HALF = 0.8;
  // Model answer delay (ns), switch segment charge time (ns)
  localparam real DEV_DLY = 3.0;
  localparam real SEG_DLY = 12.0;
  // Time-outs (aon_clk cycles)
  localparam int REQ_TIMEOUT = 3000;
  localparam int APB_TIMEOUT = 400;

  // Register map (the specification's "Registers")
  localparam logic [15:0] A_ID = 16'h0000;
  localparam logic [15:0] A_CONFIG0 = 16'h0004;
  localparam logic [15:0] A_CONFIG1 = 16'h0008;
  localparam logic [15:0] A_IRQ_RAW = 16'h0010;
  localparam logic [15:0] A_IRQ_EN = 16'h0014;
  localparam logic [15:0] A_IRQ_STATUS = 16'h0018;
  localparam logic [15:0] A_PD_DONE = 16'h0020;
  localparam logic [15:0] A_INRUSH_BUDGET = 16'h0040;
  localparam logic [15:0] A_ACK_TIMEOUT = 16'h004C;
  localparam logic [15:0] A_RST_REASON = 16'h0058;
  localparam logic [15:0] A_RST_STATUS = 16'h0060;
  localparam logic [15:0] A_UNMAPPED = 16'h0100;
  localparam logic [15:0] A_PD0_REQ = 16'h0800;
  localparam logic [15:0] A_PD0_STATUS = 16'h0808;
  localparam logic [15:0] A_CLK0_STATUS = 16'h1004;

  localparam logic [31:0] ID_VALUE = 32'h4152_0100;
  // CONFIG0: [7:0] NUM_PD, [15:8] NUM_SLOT, [23:16] NUM_CLK, [31:24] NUM_RST
  localparam logic [31:0] CONFIG0_VALUE = {8'(NUM_RST), 8'(NUM_CLK), 8'(NUM_SLOT), 8'(NUM_PD)};
  // CONFIG1: [3:0] NUM_PLL, [7:4] NUM_DVFS, [11:8] NUM_SENSOR, [15:12] NUM_BRIDGE,
  // [23:16] NUM_WAKE, [27:24] QDEPTH
  localparam logic [31:0] CONFIG1_VALUE = {
    4'h0, 4'(QDEPTH), 8'(NUM_WAKE), 4'(NUM_BRIDGE), 4'(NUM_SENSOR), 4'(NUM_DVFS), 4'(NUM_PLL)
  };
  localparam logic [31:0] INRUSH_BUDGET_RST = 32'h3FF;
  localparam logic [31:0] ACK_TIMEOUT_RST = 32'h1000;
  localparam logic [31:0] RST_REASON_POR = 32'h1;

  // Modes (arp_mode_e), request results (arp_result_e), P-Channel PSTATE values
  localparam logic [2:0] MODE_OFF = 3'd0;
  localparam logic [2:0] MODE_ON = 3'd3;
  localparam logic [1:0] RES_DONE = 2'd1;
  localparam logic [3:0] PSTATE_OFF = 4'h0;
  localparam logic [3:0] PSTATE_ON = 4'h8;

  // Bring-up topology (the specification's architecture): clock c in domain c mod 3, reset
  // domain r in domain r mod 3, slot 0 Q-Channel, slot 1 P-Channel, bridge b joins b and b+1.
  localparam logic [NUM_CLK-1:0] PD0_CLKS = 8'b0100_1001;  // clocks 0, 3, 6
  localparam logic [NUM_RST-1:0] PD0_RSTS = 4'b1001;  // reset domains 0, 3

  // ---------------------------------------------------------------------------------------------
  // Pins
  // ---------------------------------------------------------------------------------------------
  logic                          aon_clk;
  logic                          apb_clk;
  logic                          ref_clk;
  logic [           NUM_PLL-1:0] pll_clk;
  logic                          por_n;
  logic                          presetn;
  logic                          psel;
  logic                          penable;
  logic                          pwrite;
  logic [                  15:0] paddr;
  logic [                  31:0] pwdata;
  logic [                   3:0] pstrb;
  logic [                   2:0] pprot;
  wire                           pready;
  wire  [                  31:0] prdata;
  wire                           pslverr;
  wire                           irq;
  wire                           irq_ns;
  logic [          NUM_WAKE-1:0] wake;
  wire  [              NDEV-1:0] dev_preq;
  wire  [            4*NDEV-1:0] dev_pstate;
  logic [              NDEV-1:0] dev_paccept;
  wire  [              NDEV-1:0] dev_qreqn;
  logic [              NDEV-1:0] dev_qacceptn;
  wire  [        NUM_BRIDGE-1:0] brg_qreqn;
  logic [        NUM_BRIDGE-1:0] brg_qacceptn;
  wire  [            NUM_PD-1:0] lgcpwrn;
  wire  [            NUM_PD-1:0] lgcretn;
  wire  [            NUM_PD-1:0] rampwrn;
  wire  [            NUM_PD-1:0] ramretn;
  wire  [NUM_PD*NUM_LGC_SEG-1:0] lgc_seg_en;
  logic [NUM_PD*NUM_LGC_SEG-1:0] lgc_seg_ack;
  wire  [NUM_PD*NUM_RAM_SEG-1:0] ram_seg_en;
  logic [NUM_PD*NUM_RAM_SEG-1:0] ram_seg_ack;
  wire  [            NUM_PD-1:0] iso_en;
  wire  [            NUM_PD-1:0] ret_save;
  wire  [            NUM_PD-1:0] ret_restore;
  wire  [           NUM_CLK-1:0] gclk;
  wire  [           NUM_CLK-1:0] clk_qreqn;
  logic [           NUM_CLK-1:0] clk_qacceptn;
  wire  [           NUM_RST-1:0] rst_n;
  wire  [           NUM_PLL-1:0] pll_en;
  wire  [         8*NUM_PLL-1:0] pll_cfg;
  logic [           NUM_PLL-1:0] pll_lock;
  wire  [          NUM_DVFS-1:0] vreg_req;
  wire  [        8*NUM_DVFS-1:0] vreg_code;
  logic [          NUM_DVFS-1:0] vreg_ack;
  wire  [        NUM_SENSOR-1:0] ts_req;
  logic [        NUM_SENSOR-1:0] ts_ack;
  wire                           thermtrip;
  wire  [ NUM_DVFS*NUM_ROSC-1:0] rosc_req;
  logic [ NUM_DVFS*NUM_ROSC-1:0] rosc_ack;
  wire                           sys_sleep_ack;
  wire  [            NUM_PD-1:0] dbg_pwrup_ack;

  int                            errors;
  bit                            check_known;

  // ---------------------------------------------------------------------------------------------
  // Design: the synthesized netlist (flat ports, outer index first)
  // ---------------------------------------------------------------------------------------------
  arp_pmu_bringup u_dut (
      // Always-on clock, power-on reset, clock sources, DFT
      .aon_clk_i      (aon_clk),
      .por_ni         (por_n),
      .ref_clk_i      (ref_clk),
      .pll_clk_i      (pll_clk),
      .dft_test_en_i  (1'b0),
      // APB4
      .apb_clk_i      (apb_clk),
      .presetn_i      (presetn),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .pready_o       (pready),
      .prdata_o       (prdata),
      .pslverr_o      (pslverr),
      // Interrupts and wake
      .irq_s_o        (irq),
      .irq_ns_o       (irq_ns),
      .wake_i         (wake),
      // Device slots
      .dev_preq_o     (dev_preq),
      .dev_pstate_o   (dev_pstate),
      .dev_paccept_i  (dev_paccept),
      .dev_pdeny_i    ('0),
      .dev_pactive_i  ('0),
      .dev_qreqn_o    (dev_qreqn),
      .dev_qacceptn_i (dev_qacceptn),
      .dev_qdeny_i    ('0),
      .dev_qactive_i  ('0),
      // Bridges
      .brg_qreqn_o    (brg_qreqn),
      .brg_qacceptn_i (brg_qacceptn),
      .brg_qdeny_i    ('0),
      .brg_qactive_i  ('0),
      // Power switches, retention, isolation
      .lgcpwrn_o      (lgcpwrn),
      .lgcretn_o      (lgcretn),
      .rampwrn_o      (rampwrn),
      .ramretn_o      (ramretn),
      .lgc_seg_en_o   (lgc_seg_en),
      .lgc_seg_ack_i  (lgc_seg_ack),
      .ram_seg_en_o   (ram_seg_en),
      .ram_seg_ack_i  (ram_seg_ack),
      .iso_en_o       (iso_en),
      .ret_save_o     (ret_save),
      .ret_restore_o  (ret_restore),
      // Gated clocks and their Q-Channels; QACTIVE high keeps idle auto-gating off
      .gclk_o         (gclk),
      .clk_qreqn_o    (clk_qreqn),
      .clk_qacceptn_i (clk_qacceptn),
      .clk_qdeny_i    ('0),
      .clk_qactive_i  ('1),
      // Resets
      .warm_rst_ni    (1'b1),
      .wdog_rst_ni    (1'b1),
      .rst_no         (rst_n),
      // PLLs
      .pll_en_o       (pll_en),
      .pll_cfg_o      (pll_cfg),
      .pll_lock_i     (pll_lock),
      // Voltage regulator
      .vreg_req_o     (vreg_req),
      .vreg_code_o    (vreg_code),
      .vreg_ack_i     (vreg_ack),
      // Thermal sensors (the coldest reading)
      .ts_req_o       (ts_req),
      .ts_ack_i       (ts_ack),
      .ts_data_i      ('0),
      .thermtrip_o    (thermtrip),
      // Ring-oscillator monitors (a constant count), busy levels idle, no system sleep request,
      // no debug power-up request
      .rosc_req_o     (rosc_req),
      .rosc_ack_i     (rosc_ack),
      .rosc_cnt_i     ({(NUM_DVFS * NUM_ROSC) {ROSC_CNT_W'(1000)}}),
      .busy_i         ('0),
      .droop_i        ('0),
      .sys_sleep_req_i(1'b0),
      .sys_sleep_ack_o(sys_sleep_ack),
      .dbg_pwrup_req_i('0),
      .dbg_pwrup_ack_o(dbg_pwrup_ack)
  );

  // ---------------------------------------------------------------------------------------------
  // Clocks (mutually asynchronous start phases)
  // ---------------------------------------------------------------------------------------------
  initial begin
    aon_clk = 1'b0;
    forever #(AON_HALF) aon_clk = ~aon_clk;
  end
  initial begin
    apb_clk = 1'b0;
    #0.3;
    forever #(APB_HALF) apb_clk = ~apb_clk;
  end
  initial begin
    ref_clk = 1'b0;
    #0.1;
    forever #(SRC_HALF) ref_clk = ~ref_clk;
  end
  initial begin
    pll_clk = '0;
    #0.5;
    forever #(SRC_HALF) pll_clk = ~pll_clk;
  end

  // ---------------------------------------------------------------------------------------------
  // Models: every answer follows its request after a delay, asynchronous to the clocks
  // ---------------------------------------------------------------------------------------------
  always @(dev_qreqn) dev_qacceptn <= #(DEV_DLY) dev_qreqn;
  always @(dev_preq) dev_paccept <= #(DEV_DLY) dev_preq;
  always @(brg_qreqn) brg_qacceptn <= #(DEV_DLY) brg_qreqn;
  always @(clk_qreqn) clk_qacceptn <= #(DEV_DLY) clk_qreqn;
  always @(lgc_seg_en) lgc_seg_ack <= #(SEG_DLY) lgc_seg_en;
  always @(ram_seg_en) ram_seg_ack <= #(SEG_DLY) ram_seg_en;
  always @(pll_en) pll_lock <= #(SEG_DLY) pll_en;
  always @(vreg_req) vreg_ack <= #(SEG_DLY) vreg_req;
  always @(ts_req) ts_ack <= #(DEV_DLY) ts_req;
  always @(rosc_req) rosc_ack <= #(SEG_DLY) rosc_req;

  // Devices and switches start in their reset state (QACCEPTn low, acknowledges low).
  initial begin
    dev_qacceptn = '0;
    dev_paccept  = '0;
    brg_qacceptn = '0;
    clk_qacceptn = '0;
    lgc_seg_ack  = '0;
    ram_seg_ack  = '0;
    pll_lock     = '0;
    vreg_ack     = '0;
    ts_ack       = '0;
    wake         = '0;
    rosc_ack     = '0;
  end

  // ---------------------------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------------------------
  function automatic void error(input string msg);
    errors++;
    $display("arp_gate_tb: ERROR at %0t: %s", $realtime, msg);
  endfunction

  task automatic expect32(input string what, input logic [31:0] got, input logic [31:0] exp);
    if (got !== exp) error($sformatf("%s: got 0x%08h, expected 0x%08h", what, got, exp));
  endtask

  // Every output pin as one vector, and its value after power-on reset (the specification's
  // top-level port table): PSTATE OFF, QREQn low, switch and retention controls high,
  // isolation on, resets asserted, everything else low. gclk_o is closed (low) at reset.
  function automatic logic [255:0] outputs();
    return {
      pready,
      prdata,
      pslverr,
      irq,
      irq_ns,
      dev_preq,
      dev_pstate,
      dev_qreqn,
      brg_qreqn,
      lgcpwrn,
      lgcretn,
      rampwrn,
      ramretn,
      lgc_seg_en,
      ram_seg_en,
      iso_en,
      ret_save,
      ret_restore,
      gclk,
      clk_qreqn,
      rst_n,
      pll_en,
      pll_cfg,
      vreg_req,
      vreg_code,
      ts_req,
      thermtrip,
      rosc_req,
      sys_sleep_ack,
      dbg_pwrup_ack
    };
  endfunction

  function automatic logic [255:0] outputs_reset();
    return {
      1'b0,  // pready
      32'h0,  // prdata
      1'b0,  // pslverr
      1'b0,  // irq (secure)
      1'b0,  // irq_ns
      {NDEV{1'b0}},  // dev_preq
      {NDEV{PSTATE_OFF}},  // dev_pstate
      {NDEV{1'b0}},  // dev_qreqn
      {NUM_BRIDGE{1'b0}},  // brg_qreqn
      {NUM_PD{1'b1}},  // lgcpwrn
      {NUM_PD{1'b1}},  // lgcretn
      {NUM_PD{1'b1}},  // rampwrn
      {NUM_PD{1'b1}},  // ramretn
      {(NUM_PD * NUM_LGC_SEG) {1'b0}},  // lgc_seg_en
      {(NUM_PD * NUM_RAM_SEG) {1'b0}},  // ram_seg_en
      {NUM_PD{1'b1}},  // iso_en
      {NUM_PD{1'b0}},  // ret_save
      {NUM_PD{1'b0}},  // ret_restore
      {NUM_CLK{1'b0}},  // gclk
      {NUM_CLK{1'b0}},  // clk_qreqn
      {NUM_RST{1'b0}},  // rst_no
      {NUM_PLL{1'b0}},  // pll_en
      {(8 * NUM_PLL) {1'b0}},  // pll_cfg
      {NUM_DVFS{1'b0}},  // vreg_req
      {(8 * NUM_DVFS) {1'b0}},  // vreg_code
      {NUM_SENSOR{1'b0}},  // ts_req
      1'b0,  // thermtrip
      {(NUM_DVFS * NUM_ROSC) {1'b0}},  // rosc_req
      1'b0,  // sys_sleep_ack
      {NUM_PD{1'b0}}  // dbg_pwrup_ack
    };
  endfunction

  // (2) No unknown output bit on any aon_clk edge once both resets are released; the first edge
  // with an unknown bit is reported, with every output bit.
  bit reported_x;
  always @(posedge aon_clk) begin
    if (check_known && !reported_x && ((^outputs()) === 1'bx)) begin
      reported_x = 1'b1;
      error($sformatf("unknown output after reset: %b", outputs()));
    end
  end

  // Step order at the pins of domain 0 (the specification's power sequences), on every aon_clk
  // edge while the directed test runs:
  // - isolation goes off only with every switch segment enabled and every reset domain of the
  //   domain released;
  // - a device Q-Channel exits (QREQn high) only with isolation off;
  // - a switch segment is disabled only with isolation on and the domain's reset asserted;
  // - the clocks' QREQn is high only with every segment enabled.
  logic                   iso0_q;
  logic [NUM_LGC_SEG-1:0] lgc0_q;
  logic                   qreqn0_q;
  bit                     order_on;
  always @(posedge aon_clk) begin
    if (order_on) begin
      if (iso0_q && !iso_en[0] && (lgc_seg_en[NUM_LGC_SEG-1:0] !== '1 || ram_seg_en[0] !== 1'b1 ||
                                   (rst_n & PD0_RSTS) !== PD0_RSTS))
        error("isolation off before the switches are on and the reset domains released");
      if (!qreqn0_q && dev_qreqn[0] && iso_en[0]) error("device QREQn high with isolation on");
      if ((lgc0_q & ~lgc_seg_en[NUM_LGC_SEG-1:0]) != '0 && (!iso_en[0] || (rst_n & PD0_RSTS) != '0))
        error("switch segment off with isolation off or a reset domain released");
      if ((clk_qreqn & PD0_CLKS) != '0 && lgc_seg_en[NUM_LGC_SEG-1:0] !== '1)
        error("clock QREQn high with the logic segments off");
    end
    iso0_q   <= iso_en[0];
    lgc0_q   <= lgc_seg_en[NUM_LGC_SEG-1:0];
    qreqn0_q <= dev_qreqn[0];
  end

  // ---------------------------------------------------------------------------------------------
  // APB4 requester: setup phase, then access phase until PREADY; inputs change after the
  // falling edge of apb_clk so that no input moves at a sampling edge.
  // ---------------------------------------------------------------------------------------------
  task automatic apb_access(input logic write, input logic [15:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    int n;
    @(negedge apb_clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = strb;
    @(negedge apb_clk);
    penable = 1'b1;
    n       = 0;
    @(posedge apb_clk);
    while (pready !== 1'b1 && n < APB_TIMEOUT) begin
      n++;
      @(posedge apb_clk);
    end
    if (pready !== 1'b1) error($sformatf("APB access to 0x%04h: no PREADY", addr));
    rdata = prdata;
    err   = pslverr;
    @(negedge apb_clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] wdata);
    logic [31:0] rdata;
    logic        err;
    apb_access(1'b1, addr, wdata, 4'hF, rdata, err);
    if (err !== 1'b0) error($sformatf("write 0x%08h to 0x%04h: PSLVERR", wdata, addr));
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] rdata);
    logic err;
    apb_access(1'b0, addr, 32'h0, 4'h0, rdata, err);
    if (err !== 1'b0) error($sformatf("read of 0x%04h: PSLVERR", addr));
  endtask

  task automatic check_reg(input string name, input logic [15:0] addr, input logic [31:0] exp);
    logic [31:0] v;
    apb_read(addr, v);
    expect32(name, v, exp);
  endtask

  // Waits for irq_s_o (IRQ_EN holds the DONE source), then checks the domain's status, clears the
  // event bits and checks that irq_s_o falls.
  task automatic request_pd0(input logic [2:0] mode);
    int          n;
    logic [31:0] v;
    apb_write(A_PD0_REQ, {29'h0, mode});
    n = 0;
    while (irq !== 1'b1 && n < REQ_TIMEOUT) begin
      n++;
      @(posedge aon_clk);
    end
    if (irq !== 1'b1) begin
      error($sformatf("request of mode %0d: no DONE interrupt in %0d cycles", mode, REQ_TIMEOUT));
      return;
    end
    $display("arp_gate_tb: domain 0 request of mode %0d: interrupt after %0d aon_clk cycles", mode,
             n);
    // PD_STATUS: settled mode [1:0], effective target [3:2], busy [4], fault [5], result [7:6]
    apb_read(A_PD0_STATUS, v);
    if (v[1:0] !== mode[1:0] || v[3:2] !== mode[1:0] || v[4] !== 1'b0 || v[5] !== 1'b0 ||
        v[7:6] !== RES_DONE)
      error($sformatf("PD_STATUS 0x%08h after the request of mode %0d", v, mode));
    check_reg("PD_DONE", A_PD_DONE, 32'h1);
    check_reg("IRQ_STATUS", A_IRQ_STATUS, 32'h1);
    apb_write(A_PD_DONE, 32'h1);
    apb_write(A_IRQ_RAW, 32'h1);
    check_reg("IRQ_RAW after clear", A_IRQ_RAW, 32'h0);
    repeat (4) @(posedge aon_clk);
    if (irq !== 1'b0) error("irq_s_o still high after IRQ_RAW clear");
  endtask

  // Domain 0 pins after it settled in mode ON or OFF; domains 1 and 2 stay OFF.
  task automatic check_pd0_pins(input bit on);
    logic [3:0] pst;
    pst = on ? PSTATE_ON : PSTATE_OFF;
    if (lgcpwrn !== {2'b11, !on} || rampwrn !== {2'b11, !on} || lgcretn !== 3'b111 ||
        ramretn !== 3'b111)
      error($sformatf(
            "switch controls lgcpwrn %b rampwrn %b lgcretn %b ramretn %b",
            lgcpwrn,
            rampwrn,
            lgcretn,
            ramretn
            ));
    if (lgc_seg_en !== {4'b0000, {2{on}}} || ram_seg_en !== {2'b00, on})
      error($sformatf("segment enables lgc %b ram %b", lgc_seg_en, ram_seg_en));
    if (iso_en !== {2'b11, !on} || ret_save !== 3'b000 || ret_restore !== 3'b000)
      error($sformatf("isolation %b save %b restore %b", iso_en, ret_save, ret_restore));
    // Slot 0 Q-Channel: QREQn high in ON; slot 1 P-Channel: PSTATE ON, PREQ low once accepted
    if (dev_qreqn[0] !== on || dev_qreqn[NDEV-1:2] !== '0)
      error($sformatf("device QREQn %b", dev_qreqn));
    if (dev_pstate[7:4] !== pst || dev_preq !== '0)
      error($sformatf("device PSTATE %h PREQ %b", dev_pstate, dev_preq));
    if ((clk_qreqn & PD0_CLKS) !== (on ? PD0_CLKS : '0) || (clk_qreqn & ~PD0_CLKS) !== '0)
      error($sformatf("clock QREQn %b", clk_qreqn));
    if (rst_n !== (on ? PD0_RSTS : '0)) error($sformatf("reset domain outputs %b", rst_n));
    check_reg("RST_STATUS", A_RST_STATUS, on ? 32'(PD0_RSTS) : 32'h0);
  endtask

  // Counts rising edges of the domain's gated clock 0 over 20 aon_clk cycles (ratio 1 on the
  // reference clock: about 62 edges while open, none while closed).
  task automatic check_gclk0(input bit on);
    int edges;
    edges = 0;
    fork
      begin
        repeat (20) @(posedge aon_clk);
      end
      begin
        forever begin
          @(posedge gclk[0]);
          edges++;
        end
      end
    join_any
    disable fork;
    if (on && edges < 50) error($sformatf("gclk_o[0] open: %0d edges in 20 cycles", edges));
    if (!on && edges != 0) error($sformatf("gclk_o[0] closed: %0d edges in 20 cycles", edges));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------------------------
  initial begin
    logic [31:0] v;
    logic        err;
    $timeformat(-9, 1, " ns", 0);
    errors      = 0;
    check_known = 1'b0;
    reported_x  = 1'b0;
    order_on    = 1'b0;
    por_n       = 1'b0;
    presetn     = 1'b0;
    psel        = 1'b0;
    penable     = 1'b0;
    pwrite      = 1'b0;
    paddr       = '0;
    pwdata      = '0;
    pstrb       = '0;
    pprot       = '0;

    // (1) Reset values while both resets are held
    repeat (20) @(posedge aon_clk);
    if (outputs() !== outputs_reset())
      error($sformatf("outputs in reset:\n  got      %b\n  expected %b", outputs(), outputs_reset()
            ));
    else $display("arp_gate_tb: every control output at its reset value in reset");
    @(negedge aon_clk);
    por_n = 1'b1;
    repeat (4) @(negedge apb_clk);
    presetn = 1'b1;

    // (2) Known outputs from the release on
    repeat (2) @(posedge aon_clk);
    check_known = 1'b1;
    repeat (100) @(posedge aon_clk);
    if ((^outputs()) !== 1'bx && outputs() === outputs_reset())
      $display("arp_gate_tb: every output known and at its reset value 100 cycles after reset");
    else if ((^outputs()) !== 1'bx) error("an output left its reset value with no request");

    // (3) Directed test
    check_reg("ID", A_ID, ID_VALUE);
    check_reg("CONFIG0", A_CONFIG0, CONFIG0_VALUE);
    check_reg("CONFIG1", A_CONFIG1, CONFIG1_VALUE);
    check_reg("INRUSH_BUDGET", A_INRUSH_BUDGET, INRUSH_BUDGET_RST);
    check_reg("ACK_TIMEOUT", A_ACK_TIMEOUT, ACK_TIMEOUT_RST);
    check_reg("RST_REASON", A_RST_REASON, RST_REASON_POR);
    apb_access(1'b0, A_UNMAPPED, 32'h0, 4'h0, v, err);
    if (err !== 1'b1) error("read of an unmapped address: no PSLVERR");
    apb_write(A_IRQ_EN, 32'h1);
    check_reg("IRQ_EN", A_IRQ_EN, 32'h1);
    check_pd0_pins(1'b0);
    check_gclk0(1'b0);

    order_on = 1'b1;
    request_pd0(MODE_ON);
    check_pd0_pins(1'b1);
    check_reg("CLK_STATUS of clock 0", A_CLK0_STATUS, 32'h3);
    check_gclk0(1'b1);
    request_pd0(MODE_OFF);
    check_pd0_pins(1'b0);
    check_gclk0(1'b0);
    order_on = 1'b0;

    repeat (10) @(posedge aon_clk);
    if (errors == 0) $display("arp_gate_tb: PASS");
    else $display("arp_gate_tb: FAIL (%0d errors)", errors);
    $finish;
  end

  // Time-out of the whole run (simulated time)
  initial begin
    #(200_000);
    $display("arp_gate_tb: FAIL (time-out, the sequence did not finish)");
    $finish;
  end

endmodule
