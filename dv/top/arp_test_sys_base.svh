// Base of the system power-state controller's top-level tests (specification: system
// power-state controller section): the state table and control registers, software moves, the
// sleep handshake through the test bench's requester, the wake causes, and bounded waits on the
// controller's model and on the pins. The reference model (arp_ref_sys) predicts the controller
// from the register writes and the pins and checks the acknowledge at the pins and SYS_STATUS,
// SYS_PARTIAL, SYS_COUNT, SYS_EVT and interrupt source 20 in the reads; the existing models
// check every domain's transitions, the dependency and clock rules and the inrush budget.
class arp_test_sys_base extends arp_test_dyn_base;
  // Wake causes a test applies (the model's cause bits, SYS_STATUS [20:16])
  localparam int CauseWake = arp_ref_sys::C_WAKE;
  localparam int CauseTimer = arp_ref_sys::C_TIMER;
  localparam int CauseIrq = arp_ref_sys::C_IRQ;
  localparam int CauseReqLow = arp_ref_sys::C_REQ_LOW;
  localparam int CauseTimerNear = 5;  // a comparator value a few hundred cycles ahead
  // Bounds, aon_clk cycles: a move of every domain through its sequences (each transition a
  // few hundred cycles with the default device and switch models, domains in parallel under
  // the inrush budget), and the handshake's steps once the domains are there
  localparam int unsigned MoveMax = 30000;
  localparam int unsigned StepMax = 2000;
  localparam int unsigned NearCycles = 300;

  int                 modes                                     [NUM_SYS_ROW] [NUM_PD];
  logic        [31:0] masks                                     [NUM_SYS_ROW];
  int                 wake_row                                  [NUM_SYS_ROW];
  int unsigned        n_wake_w;  // the wake input the tests use
  int unsigned        n_cmp;  // the comparator the tests use

  function new(arp_env env, string name);
    super.new(env, name);
    n_wake_w = NUM_WAKE - 1;
    n_cmp    = NUM_WKUP_CMP - 1;
    for (int r = 0; r < NUM_SYS_ROW; r++) begin
      masks[r]    = '0;
      wake_row[r] = 0;
      for (int d = 0; d < NUM_PD; d++) modes[r][d] = ModeOn;
    end
  endfunction

  // ---- Registers ------------------------------------------------------------------------------
  // Row r from modes, masks and wake_row (no DVFS domain participates).
  task write_row(int r);
    logic [31:0] m0;
    logic [31:0] m1;
    m0 = '0;
    m1 = '0;
    for (int d = 0; d < NUM_PD; d++) begin
      if (d < 16) m0[2*d+:2] = 2'(modes[r][d]);
      else m1[2*(d-16)+:2] = 2'(modes[r][d]);
    end
    env.wr(sys_row_reg(r, SYS_ROW_MASK), masks[r]);
    env.wr(sys_row_reg(r, SYS_ROW_CFG), 32'(wake_row[r]));
    env.wr(sys_row_reg(r, SYS_ROW_OPP), 32'h0);
    env.wr(sys_row_reg(r, SYS_ROW_MODE0), m0);
    if (NUM_PD > 16) env.wr(sys_row_reg(r, SYS_ROW_MODE1), m1);
  endtask

  task sys_ctrl(bit sleep_en, bit pback, int sleep_row);
    logic [31:0] v;
    v                        = '0;
    v[SYS_CTRL_SLEEP_EN]     = sleep_en;
    v[SYS_CTRL_PARTIAL_BACK] = pback;
    v[SYS_CTRL_ROW_LSB+:3]   = 3'(sleep_row);
    env.wr(sys_reg(SYS_CTRL), v);
  endtask

  task sys_cmd(int row, bit hold = 1'b0, bit rel = 1'b0);
    logic [31:0] v;
    v                  = 32'(row & 7);
    v[SYS_CMD_HOLD]    = hold;
    v[SYS_CMD_RELEASE] = rel;
    env.wr(sys_reg(SYS_CMD), v);
  endtask

  // The controller's registers, compared with the model (fields in flux are masked by it).
  task check_sys(string what);
    env.rd(sys_reg(SYS_STATUS));
    env.rd(sys_reg(SYS_PARTIAL));
    env.rd(sys_reg(SYS_COUNT));
    env.rd(sys_reg(SYS_EVT));
    env.rd(REG_IRQ_RAW);
  endtask

  task clear_evt();
    env.wr(sys_reg(SYS_EVT), 32'hF);
    env.wr(REG_IRQ_RAW, 32'h1 << IRQ_SYS);
  endtask

  // ---- Waits ------------------------------------------------------------------------------------
  // The controller idle in the model with nothing due, and its register fields out of flux.
  task wait_sys_idle(string what, int unsigned max = MoveMax);
    logic [31:0] v;
    env.read(REG_ID, v);  // every command written so far has arrived
    `ARP_WAIT_UNTIL(env.model.sys.st == arp_ref_sys::ST_IDLE && env.model.sys.quiet(), max, what)
  endtask

  // The controller asleep in the model (acknowledge high), out of flux.
  function bit asleep();
    return env.model.sys.st == arp_ref_sys::ST_SLEEP && env.pmu_vif.sys_sleep_ack === 1'b1 &&
        env.model.sys.quiet();
  endfunction

  task wait_sys_sleep(string what, int unsigned max = MoveMax);
    `ARP_WAIT_UNTIL(asleep(), max, what)
  endtask

  task wait_ack(bit v, string what, int unsigned max = MoveMax);
    `ARP_WAIT_UNTIL(env.pmu_vif.sys_sleep_ack === v, max, what)
  endtask

  // Every domain of row r at its mode at the pins.
  task check_row_at_pins(int r, string what, logic [31:0] except = '0);
    for (int d = 0; d < NUM_PD; d++) begin
      if (!masks[r][d] || except[d]) continue;
      check(env.mon.rec[d] == null && env.mon.settled[d] == modes[r][d], $sformatf(
            "%s: PD%0d at %0d, row %0d gives %0d", what, d, env.mon.settled[d], r, modes[r][d]));
    end
  endtask

  // ---- Wake causes ------------------------------------------------------------------------------
  // Enables cause c as a system wake source (the others off).
  task enable_cause(int c);
    logic [31:0] src;
    env.wr(sys_reg(SYS_WAKE_EN), (c == CauseWake) ? (32'h1 << n_wake_w) : 32'h0);
    src = '0;
    if (c == CauseTimer || c == CauseTimerNear) src[n_cmp] = 1'b1;
    if (c == CauseIrq) src[SYS_SRC_IRQ_S] = 1'b1;
    env.wr(sys_reg(SYS_WAKE_SRC), src);
  endtask

  // Applies cause c (the system asleep or entering).
  task apply_cause(int c);
    logic [31:0] v;
    bit          e;
    case (c)
      CauseWake:   env.pmu_vif.wake[n_wake_w] = 1'b1;
      CauseTimer: begin
        // A value in the past: the match two cycles after the enable's execute cycle
        env.wr(wk_cmp_reg(n_cmp, WK_VAL_LO), 32'h0);
        env.wr(wk_cmp_reg(n_cmp, WK_VAL_HI), 32'h0);
        env.wr(wk_cmp_reg(n_cmp, WK_CTRL), 32'h1);
      end
      CauseTimerNear: begin
        env.read(wk_reg(WK_TS_LO), v);
        env.wr(wk_cmp_reg(n_cmp, WK_VAL_LO), v + NearCycles);
        env.wr(wk_cmp_reg(n_cmp, WK_VAL_HI), 32'h0);
        env.wr(wk_cmp_reg(n_cmp, WK_CTRL), 32'h1);
      end
      CauseIrq: begin
        // DEP_ERR (a dependency row naming its own domain, refused) with its enable: the secure
        // line rises
        env.wr(REG_IRQ_EN, 32'h1 << IRQ_DEP_ERR);
        dep(0, 32'h1, e);
        check(e, "a dependency row naming its own domain was not refused");
      end
      CauseReqLow: env.drv.sleep_req(1'b0);
      default:     ;
    endcase
  endtask

  // Removes cause c after the wake.
  task remove_cause(int c);
    case (c)
      CauseWake: env.pmu_vif.wake[n_wake_w] = 1'b0;
      CauseTimer, CauseTimerNear: begin
        // A one-shot match cleared the enable: written 0 so that the register model agrees
        env.wr(wk_cmp_reg(n_cmp, WK_CTRL), 32'h0);
        env.wr(wk_cmp_reg(n_cmp, WK_EVT), 32'h3);
        env.wr(REG_IRQ_RAW, 32'h1 << IRQ_WKUP);
      end
      CauseIrq: begin
        env.wr(REG_IRQ_EN, 32'h0);
        env.wr(REG_IRQ_RAW, 32'h1 << IRQ_DEP_ERR);
      end
      default:   ;
    endcase
  endtask

  // One sleep through the handshake with sleep row r (its wake row in the table): request, the
  // acknowledge once the row is reached, cause c, the acknowledge's fall once the wake row is
  // reached, the request's fall. The model checks the acknowledge's edges and the registers.
  task sleep_once(int r, int c, string what);
    sys_ctrl(1'b1, 1'b0, r);
    enable_cause(c);
    wait_sys_idle({what, ": idle before the request"});
    env.drv.sleep_req(1'b1);
    wait_ack(1'b1, {what, ": acknowledge rise (sleep row reached)"});
    wait_sys_sleep({what, ": asleep"});
    check_row_at_pins(r, {what, ": asleep"});
    check_sys({what, ": asleep"});
    apply_cause(c);
    wait_ack(1'b0, {what, ": acknowledge fall (wake row reached)"});
    check_row_at_pins(wake_row[r], {what, ": awake"});
    if (c != CauseReqLow) env.drv.sleep_req(1'b0);
    remove_cause(c);
    wait_sys_idle({what, ": idle after the wake"});
    check_sys({what, ": awake"});
  endtask
endclass
