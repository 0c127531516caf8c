// Top-level test bench: the PMU in the configuration chosen by ARP_CFG_PHONE (Phone) or by
// default (Bring-up), its clocks (aon_clk 200 MHz, apb_clk 400 MHz, reference clock 250 MHz, PLL
// clocks 625 to 312.5 MHz), the interfaces, the protocol assertions and clock monitors, and the
// test named by the +TEST=<name> plusarg.
`ifdef ARP_CFG_PHONE
`define ARP_TB_DUT arp_pmu_phone
`else
`define ARP_TB_DUT arp_pmu_bringup
`endif

module tb_arp_pmu;
  import arp_tb_cfg_pkg::*;
  import arp_env_pkg::*;
  import arp_test_pkg::*;

  logic               aon_clk;
  logic               apb_clk;
  logic               ref_clk;
  logic [NUM_PLL-1:0] pll_clk;
  int                 runt    [NUM_CLK];

  arp_apb_intf apb_if (.clk(apb_clk));
  arp_pmu_intf pmu_if (.aon_clk(aon_clk));

  // Ring-oscillator monitor and busy-input pins, driven by their models (arp_avs_env), and the
  // observation points of the AVS units and governors on the interfaces between units
  arp_avs_intf avs_if (.aon_clk(aon_clk));


  for (genvar k = 0; k < NUM_DVFS; k++) begin : g_avs_obs
    assign avs_if.settled[k]     = u_dut.u_top.g_dvfs[k].settled;
    assign avs_if.avs_req[k]     = u_dut.u_top.g_dvfs[k].avs_req;
    assign avs_if.avs_ack[k]     = u_dut.u_top.g_dvfs[k].avs_ack;
    assign avs_if.req_valid[k]   = u_dut.u_top.dvfs_req_v_gov[k];
    assign avs_if.req_opp[k]     = u_dut.u_top.dvfs_req_opp_gov[k];
    assign avs_if.tgt_opp[k]     = u_dut.u_top.dvfs_sts[k].tgt_opp;
    assign avs_if.cur_opp[k]     = u_dut.u_top.dvfs_sts[k].req_opp;
    assign avs_if.dv_fault[k]    = u_dut.u_top.dvfs_sts[k].fault;
    assign avs_if.gov_restart[k] = u_dut.u_top.gov_restart[k];
    assign avs_if.avs_en[k]      = u_dut.u_top.avs_en[k];
    assign avs_if.avs_mon_en[k]  = u_dut.u_top.avs_mon_en[k];
    assign avs_if.avs_fclr[k]    = u_dut.u_top.avs_fail_clr[k];
    // In every test: a monitor request rises only with the loop enabled (a round starts only
    // enabled); the reference model checks the rest where a test starts it
    for (genvar m = 0; m < NUM_ROSC; m++) begin : g_mon_req
      a_rosc_req_en :
      assert property (@(posedge aon_clk) disable iff (!pmu_if.por_n) $rose(
          avs_if.rosc_req[k][m]
      ) |-> $past(
          avs_if.avs_en[k]
      ))
      else $error("monitor %0d of DVFS domain %0d requested with AVS disabled", m, k);
    end
  end

  // Clocks
  initial begin
    aon_clk = 1'b0;
    forever #(AON_PERIOD_PS * 1ps / 2) aon_clk = ~aon_clk;
  end

  initial begin
    apb_clk = 1'b0;
    #(700ps);
    forever #(APB_PERIOD_PS * 1ps / 2) apb_clk = ~apb_clk;
  end

  // The reference clock; the clock monitor tests may give it another half period or stop it
  // (ref_half_ps, ref_stop: a stopped clock holds its level and resumes on its half-period steps)
  initial begin
    ref_clk = 1'b0;
    #(300ps);
    forever begin
      if (pmu_if.ref_half_ps == 0) #(REF_PERIOD_PS * 1ps / 2);
      else #(pmu_if.ref_half_ps * 1ps);
      if (pmu_if.ref_stop !== 1'b1) ref_clk = ~ref_clk;
    end
  end

  for (genvar p = 0; p < NUM_PLL; p++) begin : g_pll_clk
    localparam int unsigned HalfPs = pll_period_ps(p) / 2;
    localparam int unsigned StartPs = 100 + 130 * p;
    initial begin
      pll_clk[p] = 1'b0;
      #(StartPs * 1ps);
      // While pll_stop[p] is set the clock holds its level (a stopped PLL); it resumes on the
      // same half-period grid once cleared; a non-zero pll_half_ps[p] (the clock monitor tests'
      // frequency error) replaces the half period
      forever begin
        if (pmu_if.pll_half_ps[p] == 0) #(HalfPs * 1ps);
        else #(pmu_if.pll_half_ps[p] * 1ps);
        if (pmu_if.pll_stop[p] !== 1'b1) pll_clk[p] = ~pll_clk[p];
      end
    end
  end

  // No PLL model breaks the lock protocol unless a test asks for it
  initial pmu_if.pll_lock_hold = '0;

  // Resets start high and fall just after time zero, so that every asynchronous reset sees an edge
  initial begin
    pmu_if.por_n   = 1'b1;
    apb_if.presetn = 1'b1;
    #(1ps);
    pmu_if.por_n   = 1'b0;
    apb_if.presetn = 1'b0;
  end

  initial begin
    pmu_if.warm_rst_n  = 1'b1;
    pmu_if.wdog_rst_n  = 1'b1;
    pmu_if.wake        = '0;
    pmu_if.clk_mon_en  = 1'b0;
    pmu_if.pll_stop    = '0;
    pmu_if.ref_stop    = 1'b0;
    pmu_if.ref_half_ps = 0;
    for (int p = 0; p < NUM_PLL; p++) pmu_if.pll_half_ps[p] = 0;
    pmu_if.dep_rule = '0;
    pmu_if.dbg_req  = '0;
    pmu_if.droop    = '0;
    apb_if.psel     = 1'b0;
    apb_if.penable  = 1'b0;
    apb_if.pwrite   = 1'b0;
    apb_if.paddr    = '0;
    apb_if.pwdata   = '0;
    apb_if.pstrb    = '0;
    apb_if.pprot    = '0;
    for (int c = 0; c < NUM_CLK; c++) begin
      pmu_if.gclk_rise_t[c]    = 0;
      pmu_if.gclk_min_phase[c] = REF_PERIOD_PS / 2000.0;
    end
  end

  // The system sleep request starts low (the driver's sleep_req task moves it)
  initial pmu_if.sys_sleep_req = 1'b0;

  // Design under test: the configuration's wrapper
  `ARP_TB_DUT u_dut (
      .aon_clk_i     (aon_clk),
      .por_ni        (pmu_if.por_n),
      .ref_clk_i     (ref_clk),
      .pll_clk_i     (pll_clk),
      .dft_test_en_i (1'b0),
      .apb_clk_i     (apb_clk),
      .presetn_i     (apb_if.presetn),
      .psel_i        (apb_if.psel),
      .penable_i     (apb_if.penable),
      .pwrite_i      (apb_if.pwrite),
      .paddr_i       (apb_if.paddr),
      .pwdata_i      (apb_if.pwdata),
      .pstrb_i       (apb_if.pstrb),
      .pprot_i       (apb_if.pprot),
      .pready_o      (apb_if.pready),
      .prdata_o      (apb_if.prdata),
      .pslverr_o     (apb_if.pslverr),
      .irq_s_o       (pmu_if.irq),
      .irq_ns_o      (pmu_if.irq_ns),
      .wake_i        (pmu_if.wake),
      .dev_preq_o    (pmu_if.dev_preq),
      .dev_pstate_o  (pmu_if.dev_pstate),
      .dev_paccept_i (pmu_if.dev_paccept),
      .dev_pdeny_i   (pmu_if.dev_pdeny),
      .dev_pactive_i (pmu_if.dev_pactive),
      .dev_qreqn_o   (pmu_if.dev_qreqn),
      .dev_qacceptn_i(pmu_if.dev_qacceptn),
      .dev_qdeny_i   (pmu_if.dev_qdeny),
      .dev_qactive_i (pmu_if.dev_qactive),
      .brg_qreqn_o   (pmu_if.brg_qreqn),
      .brg_qacceptn_i(pmu_if.brg_qacceptn),
      .brg_qdeny_i   (pmu_if.brg_qdeny),
      .brg_qactive_i (pmu_if.brg_qactive),
      .lgcpwrn_o     (pmu_if.lgcpwrn),
      .lgcretn_o     (pmu_if.lgcretn),
      .rampwrn_o     (pmu_if.rampwrn),
      .ramretn_o     (pmu_if.ramretn),
      .lgc_seg_en_o  (pmu_if.lgc_seg_en),
      .lgc_seg_ack_i (pmu_if.lgc_seg_ack),
      .ram_seg_en_o  (pmu_if.ram_seg_en),
      .ram_seg_ack_i (pmu_if.ram_seg_ack),
      .iso_en_o      (pmu_if.iso_en),
      .ret_save_o    (pmu_if.ret_save),
      .ret_restore_o (pmu_if.ret_restore),
      .gclk_o        (pmu_if.gclk),
      .clk_qreqn_o   (pmu_if.clk_qreqn),
      .clk_qacceptn_i(pmu_if.clk_qacceptn),
      .clk_qdeny_i   (pmu_if.clk_qdeny),
      .clk_qactive_i (pmu_if.clk_qactive),
      .warm_rst_ni   (pmu_if.warm_rst_n),
      .wdog_rst_ni   (pmu_if.wdog_rst_n),
      .rst_no        (pmu_if.rst_n),
      .pll_en_o      (pmu_if.pll_en),
      .pll_cfg_o     (pmu_if.pll_cfg),
      .pll_lock_i    (pmu_if.pll_lock),
      .vreg_req_o    (pmu_if.vreg_req),
      .vreg_code_o   (pmu_if.vreg_code),
      .vreg_ack_i    (pmu_if.vreg_ack),
      .ts_req_o      (pmu_if.ts_req),
      .ts_ack_i      (pmu_if.ts_ack),
      .ts_data_i     (pmu_if.ts_data),
      .thermtrip_o   (pmu_if.thermtrip),
      .rosc_req_o    (avs_if.rosc_req),
      .rosc_ack_i    (avs_if.rosc_ack),
      .rosc_cnt_i    (avs_if.rosc_cnt),
      .busy_i        (avs_if.busy),
      // Droop inputs: driven by the tests (low unless a test raises one)
      .droop_i       (pmu_if.droop),

      // System sleep handshake: the test bench's requester (arp_pmu_driver::sleep_req)
      .sys_sleep_req_i(pmu_if.sys_sleep_req),
      .sys_sleep_ack_o(pmu_if.sys_sleep_ack),
      // Debug power requests: driven by the tests (low unless a test raises one), the
      // acknowledge checked against the debug model
      .dbg_pwrup_req_i(pmu_if.dbg_req),
      .dbg_pwrup_ack_o(pmu_if.dbg_ack)
  );

  // Wake-up timer and debug power requests: observation points for their reference models
  assign pmu_if.wk_rst_n = u_dut.u_top.aon_rst_n;
  for (genvar r = 0; r < 2; r++) begin : g_ur_obs
    localparam int unsigned Range = (r == 0) ? arp_reg_pkg::RANGE_WKUP : arp_reg_pkg::RANGE_DBG;
    assign pmu_if.ur_wr[r]    = u_dut.u_top.sub_req[Range].wr;
    assign pmu_if.ur_rd[r]    = u_dut.u_top.sub_req[Range].rd;
    assign pmu_if.ur_addr[r]  = u_dut.u_top.sub_req[Range].addr;
    assign pmu_if.ur_strb[r]  = u_dut.u_top.sub_req[Range].strb;
    assign pmu_if.ur_wdata[r] = u_dut.u_top.sub_req[Range].wdata;
    assign pmu_if.ur_rdata[r] = u_dut.u_top.unit_rsp[Range].rdata;
    assign pmu_if.ur_evt[r]   = 32'(u_dut.u_top.unit_rsp[Range].evt);
  end
  assign pmu_if.wk_ts_lo  = u_dut.u_top.wkup_ts_lo;
  assign pmu_if.wk_ts_hi  = u_dut.u_top.wkup_ts_hi;
  assign pmu_if.wk_match  = u_dut.u_top.wkup_match;
  assign pmu_if.wk_late   = u_dut.u_top.wkup_late;
  assign pmu_if.wk_wake   = u_dut.u_top.wkup_wake;
  assign pmu_if.wk_cmp_ns = u_dut.u_top.wkup_ns;
  assign pmu_if.pd_ns     = u_dut.u_top.sec_attr.pd_ns[NUM_PD-1:0];
  assign pmu_if.dbg_hold  = u_dut.u_top.dbg_hold;
  assign pmu_if.emg_off   = u_dut.u_top.emg_pd.off[NUM_PD-1:0];
  for (genvar d = 0; d < NUM_PD; d++) begin : g_pd_obs
    assign pmu_if.pd_cur_mode[d] = u_dut.u_top.pd_sts[d].cur_mode;
    assign pmu_if.pd_busy[d]     = u_dut.u_top.pd_sts[d].busy;
    assign pmu_if.pd_fault[d]    = u_dut.u_top.pd_sts[d].fault;
  end

  // Clock frequency monitors (arp_cm_probe_pkg, while a clock monitor test has it on): every
  // rising edge of each monitored clock, and in each aon_clk cycle (sampled at its falling edge,
  // half a cycle from the edges where the flops change) the strobe of range 14, every monitor's
  // status and fault pulses, and the PLL manager's judged levels, monitor faults and fallback
  // requests. Observation only.
  for (genvar p = 0; p < NUM_PLL; p++) begin : g_cm_edge
    always @(posedge pll_clk[p]) if (arp_cm_probe_pkg::on) arp_cm_probe_pkg::add_edge(p);
  end
  always @(posedge ref_clk) if (arp_cm_probe_pkg::on) arp_cm_probe_pkg::add_edge(NUM_PLL);
  always @(negedge aon_clk) begin
    arp_cm_probe_pkg::smp_t s;
    arp_cm_probe_pkg::n_cycle++;
    if (arp_cm_probe_pkg::on) begin
      s.t         = arp_cm_probe_pkg::n_cycle;
      s.rt        = $realtime + AON_PERIOD_PS * 1ps / 2;
      s.rst_n     = u_dut.u_top.aon_rst_n;
      s.wr        = u_dut.u_top.sub_req[arp_reg_pkg::RANGE_CLKMON].wr;
      s.rd        = u_dut.u_top.sub_req[arp_reg_pkg::RANGE_CLKMON].rd;
      s.addr      = u_dut.u_top.sub_req[arp_reg_pkg::RANGE_CLKMON].addr;
      s.strb      = u_dut.u_top.sub_req[arp_reg_pkg::RANGE_CLKMON].strb;
      s.wdata     = u_dut.u_top.sub_req[arp_reg_pkg::RANGE_CLKMON].wdata;
      s.judged    = '0;
      s.mon_fault = '0;
      s.fb_req    = '0;
      for (int m = 0; m < arp_cm_probe_pkg::MAXM; m++) begin
        s.sts[m] = '0;
        s.evt[m] = '0;
      end
      for (int m = 0; m <= NUM_PLL; m++) begin
        s.sts[m] = 32'(u_dut.u_top.cm_sts[m]) & ~(32'h1 << 23);
        s.evt[m] = u_dut.u_top.cm_evt[m];
      end
      for (int p = 0; p < NUM_PLL; p++) begin
        s.judged[p]    = u_dut.u_top.pll_judged[p];
        s.mon_fault[p] = u_dut.u_top.pll_mon_fault[p];
        s.fb_req[p]    = u_dut.u_top.pll_fallback_req[p];
      end
      arp_cm_probe_pkg::q.push_back(s);
    end
  end

  // Timestamp jump of the timer tests (2^32 cycles to a carry of the low half cannot be
  // simulated): the counter flops are deposited (written by the bench) just after a rising edge,
  // so the cycle that edge starts shows the new value; they count on from there. A deposit, not a
  // force and release: Verilator routes every read of a forced variable through its force table,
  // in every evaluation of every test. The timer's own checks that the timestamp moves by one are
  // off across the jump.
  initial begin
    pmu_if.wk_jump_t   = 1'b0;
    pmu_if.wk_jump_req = 1'b0;
    pmu_if.wk_jump_to  = '0;
    forever begin
      @(posedge pmu_if.wk_jump_req);
      @(posedge aon_clk);
      #(1ps);
      $assertoff(0, u_dut.u_top.u_wkup);
      u_dut.u_top.u_wkup.lo_q   = pmu_if.wk_jump_to[31:0];
      u_dut.u_top.u_wkup.hi_q   = pmu_if.wk_jump_to[63:32];
      u_dut.u_top.u_wkup.c_q    = 1'b0;
      u_dut.u_top.u_wkup.lo_p_q = pmu_if.wk_jump_to[31:0] - 32'd1;
      pmu_if.wk_jump_t          = 1'b1;
      #(1ps);
      @(posedge aon_clk);
      #(1ps);
      pmu_if.wk_jump_t = 1'b0;
      $asserton(0, u_dut.u_top.u_wkup);
    end
  end

  // Energy counter deposit of the saturation test (arp_en_probe_pkg::dep_req): the accumulator's
  // state u_dut.u_top.u_energy.u_acc.cnt_q of each requested domain is written by the bench just
  // after a rising edge with the requested value (high and low halves, carry and saturation flag
  // 0), so the cycle that edge starts shows it; the counters add on from there. A deposit, not a
  // force and release (as for the timestamp jump). The accumulator's own checks against the
  // previous cycle are off across the deposit.
  initial begin
    arp_pkg::arp_en_cnt_t [NUM_PD-1:0] en_dep_v;
    arp_en_probe_pkg::dep_req  = 1'b0;
    arp_en_probe_pkg::dep_done = 1'b0;
    forever begin
      @(posedge aon_clk);
      if (arp_en_probe_pkg::dep_req) begin
        #(1ps);
        $assertoff(0, u_dut.u_top.u_energy.u_acc);
        en_dep_v = u_dut.u_top.u_energy.u_acc.cnt_q;
        for (int d = 0; d < NUM_PD; d++) begin
          if (arp_en_probe_pkg::dep_mask[d]) begin
            en_dep_v[d] = '{
                sat: 1'b0,
                carry: 1'b0,
                hi: arp_en_probe_pkg::dep_val[d][47:24],
                lo: arp_en_probe_pkg::dep_val[d][23:0]
            };
          end
        end
        u_dut.u_top.u_energy.u_acc.cnt_q = en_dep_v;
        arp_en_probe_pkg::dep_req        = 1'b0;
        arp_en_probe_pkg::dep_done       = 1'b1;
        #(1ps);
        @(posedge aon_clk);
        #(1ps);
        $asserton(0, u_dut.u_top.u_energy.u_acc);
      end
    end
  end

  // Statistics counter deposit of the saturation test (bench write of the RAM;
  // arp_stats_probe_pkg::dep_req): word dep_d of the statistics unit's RAM is written just after
  // a rising edge in the storage layout of the specification (statistics unit, "Storage"), in the
  // macro tiles' model at Phone and in the wrapper's flops at Bring-up.
  initial begin
    logic [508:0] st_dep_w;
    arp_stats_probe_pkg::dep_req  = 1'b0;
    arp_stats_probe_pkg::dep_done = 1'b0;
    forever begin
      @(posedge aon_clk);
      if (arp_stats_probe_pkg::dep_req) begin
        #(1ps);
        st_dep_w = '0;
        for (int c = 0; c < 5; c++) st_dep_w[48*c+:48] = arp_stats_probe_pkg::dep_cnt[c][47:0];
        for (int j = 0; j < 8; j++) begin
          st_dep_w[240+32*j+:32] = arp_stats_probe_pkg::dep_cnt[5+j][31:0];
        end
`ifdef ARP_CFG_PHONE
        begin
          int unsigned         a;
          logic        [511:0] wp;
          a = arp_stats_probe_pkg::dep_d;
          wp = 512'(st_dep_w);
          u_dut.u_top.u_stats.u_ram.g_macro.g_r[0].g_c[0].u_tile.mem[a] = wp[63:0];
          u_dut.u_top.u_stats.u_ram.g_macro.g_r[0].g_c[1].u_tile.mem[a] = wp[127:64];
          u_dut.u_top.u_stats.u_ram.g_macro.g_r[0].g_c[2].u_tile.mem[a] = wp[191:128];
          u_dut.u_top.u_stats.u_ram.g_macro.g_r[0].g_c[3].u_tile.mem[a] = wp[255:192];
          u_dut.u_top.u_stats.u_ram.g_macro.g_r[0].g_c[4].u_tile.mem[a] = wp[319:256];
          u_dut.u_top.u_stats.u_ram.g_macro.g_r[0].g_c[5].u_tile.mem[a] = wp[383:320];
          u_dut.u_top.u_stats.u_ram.g_macro.g_r[0].g_c[6].u_tile.mem[a] = wp[447:384];
          u_dut.u_top.u_stats.u_ram.g_macro.g_r[0].g_c[7].u_tile.mem[a] = wp[511:448];
        end
`else
        begin
          logic [NUM_PD-1:0][508:0] m;
          m                             = u_dut.u_top.u_stats.u_ram.g_flop.mem_q;
          m[arp_stats_probe_pkg::dep_d] = st_dep_w;
          force u_dut.u_top.u_stats.u_ram.g_flop.mem_q = m;
          #(1ps);
          release u_dut.u_top.u_stats.u_ram.g_flop.mem_q;
        end
`endif
        arp_stats_probe_pkg::dep_req  = 1'b0;
        arp_stats_probe_pkg::dep_done = 1'b1;
      end
    end
  end

  // Protocol assertions at every interface, clock monitors on every gated clock
  arp_apb_sva u_apb_sva (.bus(apb_if));
  arp_pmu_sva u_pmu_sva (
      .pins  (pmu_if),
      .chk_en(pmu_if.clk_mon_en)
  );

  // Dependency rule at the pins on the scoreboard's rule matrix, in every test: the matrix
  // carries the exemptions the specification allows while a row is reprogrammed in flight (a
  // child whose row write is open, a newly added parent of a child that is ON)
  arp_dep_sva u_dep_sva (
      .pins  (pmu_if),
      .chk_en(pmu_if.clk_mon_en)
  );

  for (genvar c = 0; c < NUM_CLK; c++) begin : g_mon
    arp_gclk_mon u_mon (
        .gclk        (pmu_if.gclk[c]),
        .en          (pmu_if.clk_mon_en),
        .min_phase_ns(pmu_if.gclk_min_phase[c]),
        .n_runt      (runt[c])
    );
  end

  always_comb begin
    int n;
    n = 0;
    for (int c = 0; c < NUM_CLK; c++) n += runt[c];
    pmu_if.n_runt_total = n;
  end

  // Test selection and run
  initial begin
    string        name;
    arp_env       env;
    arp_test_base test;
    if (!$value$plusargs("TEST=%s", name)) begin
      $error("no +TEST=<name> given");
      $fatal(1, "no test");
    end
    env = new(apb_if, pmu_if, name);
    env.attach_avs(avs_if);
    test = create_test(name, env);
    if (test == null) begin
      $error("unknown test %s", name);
      $fatal(1, "unknown test");
    end
    test.run();
  end
endmodule
