// Reads behind commands of the unit ranges (specification: registers, access classes, "Read
// behind a command": a read executes five or more cycles after the command before it, and every
// status shows the command by then, as its effect, or pending or busy): each command below is
// written and its status read right behind it, two APB transfers back to back, timed at the
// register block's ports by arp_order_pair; the value read must show the command:
// - DVFS_DROOP with enable cleared during a droop hold: DVFS_STATUS [24] (the hold, "cleared at
//   once" with the enable) low;
// - PLL_CTRL enable of an OFF PLL: PLL_STATUS request pending or a state past OFF;
// - PLL_CMD clear after a lock loss: PLL_STATUS loss count zero;
// - PLL_CTRL enable of a PLL in ERROR (a new attempt): PLL_STATUS pending or a state past ERROR;
// - DVFS_REQ of a point other than the requested one, several times: DVFS_STATUS requested
//   field the new point and busy high (the step it caused has started);
// - DVFS_CMD fault clear in FAULT: DVFS_STATUS fault low;
// - AVS_CTRL enable with the loop OFF: AVS_STATUS state past OFF; disable of a running loop:
//   AVS_STATUS OFF (or ADJUST, which ends its DVFS handshake first);
// - GOV_CTRL write with a window ended: GOV_STATUS valid and both run counts cleared;
// - GOV_CMD clear: GOV_DECS zero;
// - TH_TRIG: TH_STATUS started by TH_TRIG and an emergency step.
// Each precondition is read and checked before its command. The models of the PLL, DVFS,
// thermal, AVS and governor units follow every command, as in their own tests.
class arp_test_order_unit extends arp_test_avs_base;
  localparam int unsigned LockTimeout = 300;
  localparam int unsigned Retries = 1;
  localparam int unsigned Filter = 2;
  localparam int unsigned DroopHold = 2000;
  localparam logic [7:0] DvfsDroop = 8'h14;
  localparam logic [7:0] GovDecs = 8'h18;
  localparam logic [7:0] GovCmd = 8'h20;

  arp_order_pair o;

  function new(arp_env env, string name);
    super.new(env, name);
    o = new(env, name);
  endfunction

  function logic [15:0] pll_st_addr(int unsigned p);
    return chk.regs.pll_addr(p, arp_pdt_regs::PLL_STATUS);
  endfunction

  function logic [15:0] dvfs_st_addr(int unsigned k);
    return chk.regs.dvfs_addr(k, arp_pdt_regs::DVFS_STATUS);
  endfunction

  function string pll_str(logic [31:0] v);
    return $sformatf(
        "0x%08h (state %0d, error %0b, pending %0b, setting 0x%02h, losses %0d)",
        v,
        v[2:0],
        v[5],
        v[6],
        v[14:7],
        v[22:15]
    );
  endfunction

  function string dvfs_str(logic [31:0] v);
    return $sformatf(
        "0x%08h (freq %0d, volt %0d, target %0d, requested %0d, busy %0b, fault %0b, %s",
        v,
        v[3:0],
        v[7:4],
        v[11:8],
        v[15:12],
        v[16],
        v[17],
        $sformatf(
            "step %0d, throttle %0b)", v[22:20], v[24]
        )
    );
  endfunction

  // ---- Droop hold --------------------------------------------------------------------------
  // The domain's power domains are still OFF (no clock to throttle): the hold is the droop
  // unit's register, seen in DVFS_STATUS [24]
  task droop_case(int unsigned k);
    logic [15:0] a;
    logic [31:0] v;
    int          g;
    bit          held;
    a = chk.regs.dvfs_addr(k, DvfsDroop);
    chk.uwr(a, {16'(DroopHold), 15'd0, 1'b1});
    env.pmu_vif.droop[k] = 1'b1;
    env.wait_cycles(6);
    env.pmu_vif.droop[k] = 1'b0;
    held                 = 1'b0;
    for (int n = 0; n < 20 && !held; n++) begin
      env.read(dvfs_st_addr(k), v, 1'b0);
      held = v[24];
    end
    check(held, $sformatf(
          "DVFS %0d: no droop hold in DVFS_STATUS after a droop pulse: %s", k, dvfs_str(v)));
    o.start();
    chk.uwr(a, {16'(DroopHold), 15'd0, 1'b0});
    o.read_behind(a, dvfs_st_addr(k), v, g, "DVFS_DROOP enable cleared during a hold");
    check(
        !v[24], $sformatf(
        "DVFS %0d: DVFS_STATUS behind DVFS_DROOP enable 0 still shows the hold: %s", k, dvfs_str(v)
        ));
  endtask

  // ---- PLL ---------------------------------------------------------------------------------
  task pll_cases(int unsigned p);
    logic [31:0] v;
    int          g;
    // Enable of an OFF PLL
    env.read(pll_st_addr(p), v, 1'b0);
    check(v[2:0] == arp_pkg::PLL_ST_OFF && !v[6], $sformatf(
          "PLL %0d not OFF with nothing pending before its enable: %s", p, pll_str(v)));
    o.start();
    pll_ctrl(p, 1'b1, 8'h21);
    o.read_behind(chk.regs.pll_addr(p, arp_pdt_regs::PLL_CTRL), pll_st_addr(p), v, g,
                  "PLL_CTRL enable of an OFF PLL");
    check(v[6] || v[2:0] != arp_pkg::PLL_ST_OFF, $sformatf(
          "PLL %0d: PLL_STATUS behind the enable of the OFF PLL shows OFF, nothing pending: %s",
          p,
          pll_str(
              v
          )
          ));
    wait_pll(p, arp_pll_ref::P_LOCKED, 4000, "enable of an OFF PLL");
    // A lock loss, then the count's clear
    env.drv.pll[p].lose_lock(Filter + 4);
    `ARP_WAIT_UNTIL(chk.pll.n_loss[p] > 0, 400, $sformatf("PLL %0d lock loss", p))
    wait_pll(p, arp_pll_ref::P_LOCKED, 4000, "relock after a lock loss");
    env.read(pll_st_addr(p), v, 1'b0);
    check(v[22:15] != 0, $sformatf(
          "PLL %0d: no lock loss counted before the clear: %s", p, pll_str(v)));
    o.start();
    pll_cmd_clear_loss(p);
    o.read_behind(chk.regs.pll_addr(p, arp_pdt_regs::PLL_CMD), pll_st_addr(p), v, g,
                  "PLL_CMD clear of the loss count");
    check(v[22:15] == 0, $sformatf(
          "PLL %0d: PLL_STATUS behind PLL_CMD clear still counts losses: %s", p, pll_str(v)));
    // ERROR: a new setting that never locks, every retry; then a new attempt
    env.drv.pll[p].never_lock = 1'b1;
    pll_ctrl(p, 1'b1, 8'h33);
    wait_pll(p, arp_pll_ref::P_ERROR, (Retries + 2) * (LockTimeout + 100) + 2000,
             "a relock that never locks");
    env.read(pll_st_addr(p), v, 1'b0);
    check(v[2:0] == arp_pkg::PLL_ST_ERROR && v[5] && !v[6], $sformatf(
          "PLL %0d not in ERROR with nothing pending before the new attempt: %s", p, pll_str(v)));
    env.drv.pll[p].never_lock = 1'b0;
    o.start();
    pll_ctrl(p, 1'b1, 8'h44);
    o.read_behind(chk.regs.pll_addr(p, arp_pdt_regs::PLL_CTRL), pll_st_addr(p), v, g,
                  "PLL_CTRL enable of a PLL in ERROR");
    check(
        v[6] || v[2:0] != arp_pkg::PLL_ST_ERROR, $sformatf(
        "PLL %0d: PLL_STATUS behind the new attempt shows ERROR, nothing pending: %s", p, pll_str(v)
        ));
    wait_pll(p, arp_pll_ref::P_LOCKED, 4000, "new attempt after ERROR");
  endtask

  // ---- DVFS --------------------------------------------------------------------------------
  task dvfs_req_case(int unsigned k, int unsigned i);
    logic [31:0] v;
    int          g;
    env.read(dvfs_st_addr(k), v, 1'b0);
    check(v[15:12] != 4'(i) && !v[16], $sformatf(
          "DVFS %0d: not idle at another requested point before the request of %0d: %s",
          k,
          i,
          dvfs_str(
              v
          )
          ));
    o.start();
    dvfs_req(k, i);
    o.read_behind(chk.regs.dvfs_addr(k, arp_pdt_regs::DVFS_REQ), dvfs_st_addr(k), v, g, $sformatf(
                  "DVFS_REQ point %0d", i));
    check(v[15:12] == 4'(i) && v[16], $sformatf(
          "DVFS %0d: DVFS_STATUS behind DVFS_REQ %0d: expected requested %0d and busy, read %s",
          k,
          i,
          i,
          dvfs_str(
              v
          )
          ));
    wait_dvfs(k, 6000, $sformatf("DVFS_REQ point %0d", i));
  endtask

  task dvfs_fault_case(int unsigned k);
    logic [31:0] v;
    int          g;
    env.drv.vreg[k].never_ack = 1'b1;
    dvfs_req(k, NUM_OPP - 1);
    `ARP_WAIT_UNTIL(chk.dvfs.st[k] == arp_dvfs_ref::S_FAULT, 3000, $sformatf("DVFS %0d FAULT", k))
    env.wait_cycles(20);
    env.read(dvfs_st_addr(k), v, 1'b0);
    check(v[17], $sformatf(
          "DVFS %0d: DVFS_STATUS does not show FAULT before the clear: %s", k, dvfs_str(v)));
    env.drv.vreg[k].never_ack = 1'b0;
    o.start();
    dvfs_clear_fault(k);
    o.read_behind(chk.regs.dvfs_addr(k, arp_pdt_regs::DVFS_CMD), dvfs_st_addr(k), v, g,
                  "DVFS_CMD fault clear");
    check(!v[17], $sformatf(
          "DVFS %0d: DVFS_STATUS behind the fault clear still shows FAULT: %s", k, dvfs_str(v)));
    wait_dvfs(k, 6000, "after the fault clear");
    dvfs_evt_clear(k, 2'b11);
  endtask

  // ---- AVS and governor --------------------------------------------------------------------
  task avs_cases(int unsigned k);
    logic [31:0] v;
    int          g;
    logic [15:0] a;
    a = avs.addr(k, arp_avs_ref::AVS_STATUS);
    env.read(a, v, 1'b0);
    check(v[2:0] == 3'd0, $sformatf("AVS %0d: AVS_STATUS 0x%08h, not OFF before the enable", k, v));
    o.start();
    avs_ctrl(k, 1'b1);
    o.read_behind(avs.addr(k, arp_avs_ref::AVS_CTRL), a, v, g, "AVS_CTRL enable");
    check(v[2:0] != 3'd0, $sformatf("AVS %0d: AVS_STATUS 0x%08h behind the enable shows OFF", k, v
          ));
    env.wait_cycles(200);
    env.read(a, v, 1'b0);
    check(v[2:0] != 3'd0, $sformatf(
          "AVS %0d: AVS_STATUS 0x%08h: loop not running (test error)", k, v));
    o.start();
    avs_ctrl(k, 1'b0);
    o.read_behind(avs.addr(k, arp_avs_ref::AVS_CTRL), a, v, g, "AVS_CTRL disable");
    // ADJUST ends its DVFS handshake before OFF (the loop states: then WAIT, SUSPENDED,
    // STOPPED or OFF)
    check(v[2:0] == 3'd0 || v[2:0] == 3'd5, $sformatf(
          "AVS %0d: AVS_STATUS 0x%08h behind the disable is neither OFF nor ADJUST", k, v));
    env.wait_cycles(400);
  endtask

  task gov_cases(int unsigned k);
    logic [31:0] v;
    int          g;
    logic [15:0] a;
    a = gov.addr(k, arp_gov_ref::GOV_STATUS);
    // Enabled, not selected: windows of 256 cycles
    gov_ctrl(k, 1'b1, 1'b0, 1'b0, 0);
    env.wait_cycles(700);
    env.read(a, v, 1'b0);
    check(v[9], $sformatf("GOV %0d: GOV_STATUS 0x%08h: no window ended before the write", k, v));
    o.start();
    gov_ctrl(k, 1'b1, 1'b0, 1'b0, 0);
    o.read_behind(gov.addr(k, arp_gov_ref::GOV_CTRL), a, v, g, "GOV_CTRL write");
    check(!v[9] && v[31:16] == 16'd0, $sformatf(
          "GOV %0d: GOV_STATUS 0x%08h behind the GOV_CTRL write: valid or a run count not cleared",
          k,
          v
          ));
    // Decisions with the governor selected: every window busy-free is a down decision at most
    // down windows; then their clear
    gov_pts(k, 0, NUM_OPP - 1, NUM_OPP - 1);
    gov_hyst(k, 1, 1);
    gov_ctrl(k, 1'b1, 1'b1, 1'b0, 0);
    env.wait_cycles(1200);
    env.read(gov.addr(k, GovDecs), v, 1'b0);
    if (v == 0) begin
      $display("ORDER %s: GOV %0d made no decision in 1200 cycles: GOV_CMD case not run", name, k);
      check(1'b0, $sformatf("GOV %0d: GOV_DECS zero before its clear (test error)", k));
    end
    gov_ctrl(k, 1'b0, 1'b0, 1'b0, 0);
    wait_dvfs(k, 6000, "governor off");
    o.start();
    gov_wr(k, GovCmd, 32'h1);
    o.read_behind(gov.addr(k, GovCmd), gov.addr(k, GovDecs), v, g, "GOV_CMD clear");
    check(v == 0, $sformatf("GOV %0d: GOV_DECS 0x%08h behind GOV_CMD clear", k, v));
  endtask

  // ---- Thermal emergency -------------------------------------------------------------------
  task th_trig_case();
    logic [31:0] v;
    int          g;
    logic [15:0] a;
    a = chk.regs.th_addr(arp_pdt_regs::TH_STATUS);
    chk.uwr(chk.regs.th_addr(arp_pdt_regs::TH_EMG_MASK), 32'h0);
    env.read(a, v, 1'b0);
    check(v[11:8] == 4'd0, $sformatf("TH_STATUS 0x%08h: an emergency before TH_TRIG", v));
    o.start();
    chk.uwr(chk.regs.th_addr(arp_pdt_regs::TH_TRIG), arp_pdt_regs::TH_TRIG_KEY);
    chk.therm.start_emergency(1'b1);
    o.read_behind(chk.regs.th_addr(arp_pdt_regs::TH_TRIG), a, v, g, "TH_TRIG");
    check(v[11] && v[9:8] != 2'd0, $sformatf(
          "TH_STATUS 0x%08h behind TH_TRIG: expected started by TH_TRIG and an emergency step", v));
    `ARP_WAIT_UNTIL(env.pmu_vif.thermtrip === 1'b1, 20000, "thermtrip_o after TH_TRIG")
  endtask

  task pdt_body();
    int unsigned k;
    int unsigned p;
    k = 0;
    p = NUM_PLL - 1;
    avs_start();
    pll_timing(LockTimeout, 4, Retries, Filter);
    droop_case(k);
    pll_cases(p);
    dvfs_setup(k, 8'h10);
    dvfs_go(k, 1, "start point");
    dvfs_req_case(k, NUM_OPP - 1);
    dvfs_req_case(k, 0);
    dvfs_req_case(k, 2);
    dvfs_req_case(k, 1);
    dvfs_fault_case(k);
    rosc_skew(k, 0, 0);
    avs_points(k);
    avs_timing(k, 4, 300);
    avs_cases(k);
    gov_cases(k);
    th_trig_case();
    avs_finish();
    o.report();
    n_local_errors += o.n_errors;
  endtask
endclass
