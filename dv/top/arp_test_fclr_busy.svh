// PD_STATUS busy through a fault clear and the clear's switch-off acknowledge timeout (register
// section: PD_FAULT_CLR, PD_STATUS, PD_FCLR_DONE, PD_FCLR_FAIL, read behind a command; sequences
// section, FAULT, fault clear steps 1 and 2). Two cases, by name:
// - fclr_busy_to: domain 0 ON, one logic segment keeps its acknowledge high after its enable
//   falls, PD_REQ OFF: FAULT at LGC_OFF (SW_LGC), busy low. A clear with the acknowledge still
//   high: busy at every read until its switch-off wait can time out; after it FAULT again
//   (LGC_OFF, SW_LGC), busy low, PD_FCLR_FAIL and IRQ_RAW bit 14 set, no PD_FCLR_DONE. A second
//   clear, the acknowledge released in its wait, reaches OFF (PD_FCLR_DONE, fault low, mode OFF,
//   busy low); ON and OFF work again.
// - fclr_busy_exit: the last domain, Q-Channel and P-Channel slots alternating, devices answering
//   their exit late, its first clock's Q-Channel never answering its exit: PD_REQ ON times out at
//   the clocks' RUN (ISO, CLK) while the devices exit; a clear then waits for the answer, runs the
//   device entry and waits for the clocks, which cannot stop: abandoned (PD_FCLR_FAIL). PD_STATUS
//   read back to back from the clear: busy high at every read that completes before the earliest
//   abandon (the devices' quiesce at the pins plus ACK_TIMEOUT), low at every read issued after
//   its latest. The exit latency sweeps NumLat consecutive values, so that every cycle of the
//   Cover cycles from the answer at the pins holds a read's completion in some round.
// The reads are also compared with the reference model (in fclr_busy_exit from ModelFrom cycles
// after the answer: the model takes the FAULT as complete from the clear on).
class arp_test_fclr_busy extends arp_test_base;
  localparam int unsigned StepLgcOff = int'(arp_pkg::STEP_LGC_OFF);
  localparam int unsigned FltSwLgc = int'(arp_pkg::FLT_SW_LGC);
  localparam int unsigned ToTimeout = 80;  // ACK_TIMEOUT of fclr_busy_to
  localparam int unsigned ExTimeout = 60;  // ACK_TIMEOUT of fclr_busy_exit
  localparam int unsigned LatLo = 140;  // device exit latency of the first round
  localparam int unsigned NumLat = 16;  // rounds, one cycle of latency apart
  localparam int unsigned FastLat = 2;  // device latency once the exit is answered
  // Latest abandon after the earliest: the clear's arrival, its start, the pulse (the register
  // section's ordering rule and the sequences' FAULT section: ARR_MAX 8, START_MAX 12, 3) rounded
  localparam int unsigned EndMargin = 30;
  localparam int unsigned Cover = 32;  // cycles after the exit's answer every phase is read in
  localparam int unsigned MaxReads = 200;  // reads of one clear
  // The clear's write, cycles after the devices' exit request at the pins: after the clocks' RUN
  // timeout (ExTimeout from about that request), before the exit's answer (LatLo)
  localparam int unsigned ClrAt = ExTimeout + 24;
  // Reads compared with the model from this many cycles after the exit's answer at the pins: the
  // model takes the FAULT as complete (result FAULT, request popped), which the policy unit
  // reports once it has the answer (EXIT to FAULT)
  localparam int unsigned ModelFrom = 8;

  bit          exit_case;
  int unsigned d;
  int unsigned clk0;
  // Pin watch of one round (cycles, -1 not yet): the devices' exit request, every slot exited
  // (the exit's answer), every slot quiesced again (the clear's entry accepted)
  bit          watching;
  longint      t_req;
  longint      t_ans;
  longint      t_q;
  bit          clk0_stopped;

  // Reads of the sweep: completion minus the exit's answer, hits per cycle of Cover
  int unsigned hit                                                                [Cover];
  int unsigned n_reads;
  int unsigned n_busy_hi;
  int unsigned n_busy_lo;
  int unsigned max_gap;  // longest completion to completion of back to back reads

  function new(arp_env env, string name);
    super.new(env, name);
    exit_case = (name == "fclr_busy_exit");
  endfunction

  task rd_raw(logic [15:0] a, output logic [31:0] v);
    arp_apb_txn t;
    t         = new(1'b0, a);
    t.exp_err = 1'b0;
    env.apb.xfer(t, 1'b0);
    check(!t.err, $sformatf("read 0x%04h: PSLVERR", a));
    v = t.rdata;
  endtask

  task wr_raw(logic [15:0] a, logic [31:0] v);
    arp_apb_txn t;
    t         = new(1'b1, a, v, 4'hF);
    t.exp_err = 1'b0;
    env.apb.xfer(t, 1'b1);
    check(!t.err, $sformatf("write 0x%04h: PSLVERR", a));
  endtask

  // PD_FCLR_DONE, PD_FCLR_FAIL and IRQ_RAW bits 13 and 14 against the expected values (the
  // per-domain registers read directly, IRQ_RAW also compared with the model)
  task check_fclr(logic [31:0] done, logic [31:0] fail, string what);
    logic [31:0] v;
    rd_raw(REG_PD_FCLR_DONE, v);
    check(v == done, $sformatf("%s: PD_FCLR_DONE 0x%08h, expected 0x%08h", what, v, done));
    rd_raw(REG_PD_FCLR_FAIL, v);
    check(v == fail, $sformatf("%s: PD_FCLR_FAIL 0x%08h, expected 0x%08h", what, v, fail));
    env.read(REG_IRQ_RAW, v);
    check(v[IRQ_FCLR_DONE] == (done != 0) && v[IRQ_FCLR_FAIL] == (fail != 0), $sformatf(
          "%s: IRQ_RAW 0x%08h, expected FCLR_DONE %0b, FCLR_FAIL %0b", what, v, done != 0, fail != 0
          ));
  endtask

  task clear_all();
    wr_raw(REG_PD_FCLR_DONE, 32'hFFFF_FFFF);
    wr_raw(REG_PD_FCLR_FAIL, 32'hFFFF_FFFF);
    env.wr(REG_PD_FAULT, 32'hFFFF_FFFF);
    env.wr(REG_PD_DONE, 32'hFFFF_FFFF);
    env.wr(REG_PD_DENY, 32'hFFFF_FFFF);
    env.wr(REG_IRQ_RAW, IRQ_ALL);
  endtask

  // Polls PD_STATUS (not compared) back to back until fault; max: cycles
  task wait_fault(int unsigned max, string what);
    logic   [31:0] v;
    longint        t0;
    t0 = env.cycle();
    env.drv.wait_begin(what);
    do
      env.read(env.regs.pd_addr(d, PD_STATUS), v, 1'b0);
    while (!v[PD_ST_FAULT] && env.cycle() - t0 < max);
    env.drv.wait_end(what);
    check(v[PD_ST_FAULT], $sformatf("%s: PD%0d not in FAULT after %0d cycles", what, d, max));
  endtask

  // PD_STATUS of d (compared with the model), and its fields against the expected values
  task expect_status(bit fault, bit busy, int step, int code, string what);
    logic [31:0] v;
    env.read(env.regs.pd_addr(d, PD_STATUS), v);
    check(v[PD_ST_FAULT] == fault && v[PD_ST_BUSY] == busy, $sformatf(
          "%s: PD%0d PD_STATUS 0x%08h, expected fault %0b busy %0b", what, d, v, fault, busy));
    if (fault) begin
      check(v[PD_ST_FSTEP_LSB+:4] == 4'(step) && v[PD_ST_FCODE_LSB+:3] == 3'(code), $sformatf(
            "%s: PD%0d PD_STATUS 0x%08h, expected fault step %0d code %0d", what, d, v, step, code
            ));
    end else begin
      check(v[PD_ST_CUR_LSB+:2] == 2'd0, $sformatf(
            "%s: PD%0d PD_STATUS 0x%08h, expected settled mode OFF", what, d, v));
    end
  endtask

  // ---- fclr_busy_to ---------------------------------------------------------------------------
  task case_to();
    logic        [31:0] v;
    longint             t_w;
    longint             t_i;
    int unsigned        n_in;
    int unsigned        n_out;
    d = 0;
    env.wr(REG_ACK_TIMEOUT, 32'(ToTimeout));
    req(d, 3);
    settle($sformatf("PD%0d ON", d));
    // The switch-off's acknowledge stays high: FAULT at LGC_OFF
    env.drv.lseg[d][0].withhold_off = 1'b1;
    env.sb.fault_expect[d]          = 1'b1;
    req(d, 0);
    wait_fault(4000, "logic acknowledge held high at the switch-off");
    env.model.enter_fault(d, StepLgcOff, FltSwLgc);
    env.wait_cycles(20);
    expect_status(1'b1, 1'b0, StepLgcOff, FltSwLgc, "FAULT at the switch-off");
    env.check_status();
    clear_all();
    env.wait_cycles(20);
    check_fclr(32'h0, 32'h0, "in FAULT, before the clear");
    // The clear with the acknowledge still high: busy until its switch-off wait can time out,
    // which is ToTimeout cycles after the clear reaches the sequencer at the earliest
    env.wr(env.regs.pd_addr(d, PD_FAULT_CLR), 32'h1);
    t_w   = env.cycle();
    n_in  = 0;
    n_out = 0;
    env.drv.wait_begin("reads through the clear's switch-off wait");
    while (env.cycle() < t_w + ToTimeout + 2 * EndMargin) begin
      t_i = env.cycle();
      env.read(env.regs.pd_addr(d, PD_STATUS), v);
      check(v[PD_ST_FAULT], $sformatf(
            "PD%0d: fault low %0d cycles after the clear (PD_STATUS 0x%08h)", d, t_i - t_w, v));
      if (env.cycle() < t_w + ToTimeout) begin
        n_in++;
        check(v[PD_ST_BUSY], $sformatf(
              "PD%0d: busy low %0d cycles after the clear, inside its switch-off wait (0x%08h)",
              d,
              env.cycle() - t_w,
              v
              ));
      end else if (t_i >= t_w + ToTimeout + EndMargin) begin
        n_out++;
        check(!v[PD_ST_BUSY], $sformatf(
              "PD%0d: busy high %0d cycles after the clear, past its switch-off timeout (0x%08h)",
              d,
              t_i - t_w,
              v
              ));
      end
      env.wait_cycles(4);
    end
    env.drv.wait_end("reads through the clear's switch-off wait");
    check(n_in > 0 && n_out > 0, $sformatf(
          "reads inside the clear %0d, after its timeout %0d: both must be some", n_in, n_out));
    // Still switched off with the acknowledge high: FAULT again, abandon reported
    env.wait_cycles(100);
    check(env.mon.rec[d] != null && env.pmu_vif.lgc_seg_ack[d][0] === 1'b1, $sformatf(
          "PD%0d: the held acknowledge or its open transition gone (test error)", d));
    env.model.fault_report(d, StepLgcOff, FltSwLgc);
    expect_status(1'b1, 1'b0, StepLgcOff, FltSwLgc, "clear's switch-off timed out");
    check_fclr(32'h0, 32'h1 << d, "clear's switch-off timed out");
    env.check_status();
    $display("%s: %0d reads inside the clear's wait, %0d after its timeout", name, n_in, n_out);
    // A second clear; the acknowledge falls in its wait: OFF
    clear_all();
    env.sb.fault_clr_pend[d] = 1'b1;
    env.wr(env.regs.pd_addr(d, PD_FAULT_CLR), 32'h1);
    env.wait_cycles(10);
    env.drv.lseg[d][0].withhold_off = 1'b0;
    settle($sformatf("PD%0d OFF after the second clear", d));
    env.wait_cycles(20);
    expect_status(1'b0, 1'b0, 0, 0, "second clear reached OFF");
    check_fclr(32'h1 << d, 32'h0, "second clear reached OFF");
    env.check_status();
    clear_all();
    req(d, 3);
    settle($sformatf("PD%0d ON after the clears", d));
    req(d, 0);
    settle($sformatf("PD%0d OFF", d));
    env.check_status();
    check_fclr(32'h0, 32'h0, "end");
  endtask

  // ---- fclr_busy_exit -------------------------------------------------------------------------
  // Every cycle while watching: the round's exit request, answer and quiesce at the pins; a slot
  // that has answered its exit answers the rest at FastLat; clk0 stopped at the pins
  task watch();
    forever begin
      @(negedge env.pmu_vif.aon_clk);
      if (!watching) continue;
      for (int s = 0; s < NUM_SLOT; s++) begin
        if (t_req < 0 && env.mon.slot_exit_ev(d, s)) t_req = env.cycle();
        if (env.mon.c_qacc[d][s] === 1'b1) begin
          env.drv.qdev[d][s].lat_min = FastLat;
          env.drv.qdev[d][s].lat_max = FastLat;
        end
        if (env.mon.c_paccept[d][s] === 1'b1) begin
          env.drv.pdev[d][s].lat_min = FastLat;
          env.drv.pdev[d][s].lat_max = FastLat;
        end
      end
      if (t_req >= 0 && t_ans < 0 && env.mon.dev_exited(d)) t_ans = env.cycle();
      if (t_ans >= 0 && t_q < 0 && env.mon.dev_quiesced(d)) t_q = env.cycle();
      if (t_q >= 0 && !env.mon.c_cqreqn[clk0] && !env.mon.c_cqacc[clk0]) clk0_stopped = 1'b1;
    end
  endtask

  task exit_round(int unsigned lat);
    logic        [31:0] v;
    longint             t_w;
    longint             t_i;
    longint             t_c;
    longint             t_prev;
    longint             done_q  [$];
    int unsigned        n_after;
    int unsigned        n;
    string              w;
    w = $sformatf("exit latency %0d", lat);
    for (int s = 0; s < NUM_SLOT; s++) begin
      env.drv.qdev[d][s].lat_min = lat;
      env.drv.qdev[d][s].lat_max = lat;
      env.drv.pdev[d][s].lat_min = lat;
      env.drv.pdev[d][s].lat_max = lat;
    end
    env.drv.cdev[clk0].hold = 1'b1;
    env.sb.fault_expect[d]  = 1'b1;
    t_req                   = -1;
    t_ans                   = -1;
    t_q                     = -1;
    clk0_stopped            = 1'b0;
    watching                = 1'b1;
    req(d, 3);
    wait_fault(4000, {w, ": clock exit not answered"});
    check(t_req >= 0 && t_ans < 0, $sformatf(
          "%s: FAULT with the devices' exit not in flight (request %0d, answer %0d): not provoked",
          w,
          t_req,
          t_ans
          ));
    check(env.cycle() < t_req + ClrAt, $sformatf(
          "%s: FAULT seen %0d cycles after the devices' exit request, not before %0d",
          w,
          env.cycle() - t_req,
          ClrAt
          ));
    env.model.enter_fault(d, int'(arp_pkg::STEP_ISO), int'(arp_pkg::FLT_CLK));
    // The clear at a fixed distance from the exit request, so the reads' phase against the
    // answer moves by one cycle a round
    `ARP_WAIT_UNTIL(env.cycle() >= t_req + ClrAt, ClrAt, {w, ": the clear's cycle"})
    env.wr(env.regs.pd_addr(d, PD_FAULT_CLR), 32'h1);
    t_w     = env.cycle();
    t_prev  = t_w;
    n_after = 0;
    n       = 0;
    env.drv.wait_begin({w, ": PD_STATUS read back to back through the clear"});
    while (n_after < 3 && n < MaxReads) begin
      t_i = env.cycle();
      env.read(env.regs.pd_addr(d, PD_STATUS), v, t_ans >= 0 && t_i >= t_ans + ModelFrom);
      t_c = env.cycle();
      n++;
      done_q.push_back(t_c);
      if (n > 1 && t_c - t_prev > max_gap) max_gap = int'(t_c - t_prev);
      t_prev = t_c;
      check(v[PD_ST_FAULT], $sformatf(
            "%s: fault low %0d cycles after the clear (PD_STATUS 0x%08h)", w, t_i - t_w, v));
      if (t_q < 0 || t_c < t_q + ExTimeout) begin
        // The clocks' wait cannot have timed out: it starts after the devices' quiesce
        n_busy_hi++;
        check(v[PD_ST_BUSY], $sformatf(
              {
                "%s: busy low in a read completed %0d cycles after the clear (exit answered at ",
                "%0d, quiesced at %0d, relative to the clear; PD_STATUS 0x%08h)"
              },
              w,
              t_c - t_w,
              (t_ans < 0) ? -1 : t_ans - t_w,
              (t_q < 0) ? -1 : t_q - t_w,
              v
              ));
      end else if (t_i >= t_q + ExTimeout + EndMargin) begin
        n_after++;
        n_busy_lo++;
        check(!v[PD_ST_BUSY], $sformatf(
              "%s: busy high %0d cycles after the devices' quiesce, past the abandon (0x%08h)",
              w,
              t_i - t_q,
              v
              ));
      end
    end
    env.drv.wait_end({w, ": PD_STATUS read back to back through the clear"});
    check(n < MaxReads, $sformatf(
          "%s: the clear not abandoned at the pins within %0d reads (answer %0d, quiesce %0d)",
          w,
          MaxReads,
          t_ans,
          t_q
          ));
    n_reads += n;
    foreach (done_q[k]) begin
      if (t_ans >= 0 && done_q[k] >= t_ans && done_q[k] < t_ans + Cover) begin
        hit[done_q[k]-t_ans]++;
      end
    end
    check(!clk0_stopped, $sformatf("%s: clock %0d stopped (the case is not provoked)", w, clk0));
    check(env.mon.c_tup[d] == 4'b0101 && env.mon.segs_on(d), $sformatf(
          "%s: switched by a clear whose clocks did not stop (controls %b)", w, env.mon.c_tup[d]));
    env.model.fault_report(d, int'(arp_pkg::STEP_LGC_OFF), int'(arp_pkg::FLT_CLK));
    expect_status(1'b1, 1'b0, int'(arp_pkg::STEP_LGC_OFF), int'(arp_pkg::FLT_CLK), {
                  w, ": clear abandoned"});
    check_fclr(32'h0, 32'h1 << d, {w, ": clear abandoned"});
    env.check_status();
    // The clock answers; a second clear reaches OFF
    watching                = 1'b0;
    env.drv.cdev[clk0].hold = 1'b0;
    env.wait_cycles(100);
    clear_all();
    env.sb.fault_clr_pend[d] = 1'b1;
    env.wr(env.regs.pd_addr(d, PD_FAULT_CLR), 32'h1);
    settle({w, ": OFF after the second clear"});
    env.wait_cycles(20);
    expect_status(1'b0, 1'b0, 0, 0, {w, ": second clear reached OFF"});
    check_fclr(32'h1 << d, 32'h0, {w, ": second clear reached OFF"});
    env.check_status();
    clear_all();
  endtask

  task case_exit();
    logic  [31:0] slots;
    string        miss;
    d     = NUM_PD - 1;
    clk0  = env.mon.dom_clks[d][0];
    slots = '0;
    for (int s = 0; s < NUM_SLOT; s++) slots[2*s+:2] = (s % 2 == 0) ? 2'd2 : 2'd1;
    env.wr(env.regs.pd_addr(d, PD_SLOT), slots);
    env.wr(REG_ACK_TIMEOUT, 32'(ExTimeout));
    watching = 1'b0;
    fork
      watch();
    join_none
    for (int k = 0; k < NumLat; k++) exit_round(LatLo + k);
    // Every phase of the reads against the exit's answer
    miss = "";
    for (int c = 0; c < Cover; c++) if (hit[c] == 0) miss = {miss, $sformatf(" %0d", c)};
    check(miss == "", $sformatf(
          "no read completed at these cycles after the devices' exit answer:%s (longest gap %0d)",
          miss,
          max_gap
          ));
    $display(
        "%s: %0d PD_STATUS reads in %0d rounds (busy checked high %0d, low %0d), longest gap %0d",
        name, n_reads, NumLat, n_busy_hi, n_busy_lo, max_gap);
    for (int c = 0; c < Cover; c++) begin
      $display("%s: %0d cycles after the exit's answer: %0d reads completed", name, c, hit[c]);
    end
    req(d, 3);
    settle($sformatf("PD%0d ON", d));
    req(d, 0);
    settle($sformatf("PD%0d OFF", d));
    env.check_status();
  endtask

  task body();
    setup_default();
    env.wr(REG_IRQ_EN, 32'h0);
    n_reads   = 0;
    n_busy_hi = 0;
    n_busy_lo = 0;
    max_gap   = 0;
    foreach (hit[c]) hit[c] = 0;
    check_fclr(32'h0, 32'h0, "after reset");
    if (exit_case) case_exit();
    else case_to();
    $display("%s: model busy predictions inside a clear %0d, after an abandon %0d", name,
             env.model.fclr.n_busy_hi, env.model.fclr.n_busy_lo);
    check(env.model.fclr.n_busy_hi > 0 && env.model.fclr.n_busy_lo > 0, $sformatf(
          "model busy predictions inside a clear %0d, after an abandon %0d: both must be some",
          env.model.fclr.n_busy_hi,
          env.model.fclr.n_busy_lo
          ));
  endtask
endclass
