// Base of the power-path tests in dynamic mode: register offsets and fields typed in from the
// specification's register section, control of device, bridge and wake activity, and waits on
// the settled mode at the pins. The reference model predicts the own target of every domain in
// dynamic mode itself, from the PD_CTRL and PD_WAKE_MASK writes and the activity and wake levels
// at the pins, and checks every transition against it.
class arp_test_dyn_base extends arp_test_base;
  // Register offsets and fields (the specification's register section)
  localparam logic [15:0] RegIrqRaw = 16'h0010;
  localparam logic [15:0] RegPdDone = 16'h0020;
  localparam logic [15:0] RegPdDeny = 16'h0024;
  localparam logic [15:0] RegPdWake = 16'h002C;
  localparam logic [15:0] RegDlyPrescale = 16'h0050;
  localparam logic [15:0] RegRstStatus = 16'h0060;
  localparam int unsigned PdReq = 'h00;
  localparam int unsigned PdCtrl = 'h04;
  localparam int unsigned PdStatus = 'h08;
  localparam int unsigned PdSlot = 'h10;
  localparam int unsigned PdWakeMask = 'h14;
  localparam int unsigned PdDly0 = 'h20;
  localparam int unsigned CtrlDynEn = 0;
  localparam int unsigned CtrlDistMode = 1;
  localparam int unsigned CtrlFloorLsb = 4;
  localparam int unsigned CtrlHystLsb = 16;
  localparam int unsigned IrqWake = 5;
  // Modes (arp_mode_e) and slot types
  localparam int ModeOff = 0;
  localparam int ModeMemRet = 1;
  localparam int ModeFullRet = 2;
  localparam int ModeOn = 3;
  localparam logic [1:0] SlotP = 2'd1;
  localparam logic [1:0] SlotQ = 2'd2;
  // Step indices of the delay bytes (arp_step_e)
  localparam int unsigned StepLgcOn = 1;
  localparam int unsigned StepLgcOff = 2;
  localparam int unsigned StepRamOn = 7;
  localparam int unsigned StepRamOff = 8;
  localparam int unsigned StepSave = 13;
  localparam int unsigned StepRestore = 14;
  localparam int unsigned StepIso = 15;

  bit          dyn    [NUM_PD];  // dynamic mode programmed
  int          floor_m[NUM_PD];
  logic [31:0] wmask  [NUM_PD];

  function new(arp_env env, string name);
    super.new(env, name);
    for (int d = 0; d < NUM_PD; d++) begin
      dyn[d]     = 1'b0;
      floor_m[d] = ModeOff;
      wmask[d]   = '0;
    end
  endfunction

  // ---- Register helpers -----------------------------------------------------------------------
  function logic [31:0] ctrl_val(bit dyn_en, bit seq_mode, int floor_mode, int unsigned hyst);
    logic [31:0] v;
    v                  = '0;
    v[CtrlDynEn]       = dyn_en;
    v[CtrlDistMode]    = seq_mode;
    v[CtrlFloorLsb+:2] = 2'(floor_mode);
    v[CtrlHystLsb+:16] = 16'(hyst);
    return v;
  endfunction

  // Programs PD_CTRL of d.
  task set_ctrl(int unsigned d, bit dyn_en, int floor_mode = ModeOff, int unsigned hyst = 8,
                bit seq_mode = 1'b0);
    env.wr(env.regs.pd_addr(d, PdCtrl), ctrl_val(dyn_en, seq_mode, floor_mode, hyst));
    dyn[d]     = dyn_en;
    floor_m[d] = floor_mode;
  endtask

  task set_wake_mask(int unsigned d, logic [31:0] mask);
    env.wr(env.regs.pd_addr(d, PdWakeMask), mask);
    wmask[d] = mask;
  endtask

  // Step delay of one step (PD_DLYn byte) of domain d; the other bytes keep their values.
  task set_step_delay(int unsigned d, int unsigned step, int unsigned ticks);
    logic [15:0] a;
    logic [31:0] v;
    a                = env.regs.pd_addr(d, PdDly0 + 4 * (step / 4));
    v                = env.regs.get_rw(a);
    v[8*(step%4)+:8] = 8'(ticks);
    env.wr(a, v);
  endtask

  task clear_step_delays(int unsigned d);
    for (int i = 0; i < 4; i++) env.wr(env.regs.pd_addr(d, PdDly0 + 4 * i), 32'h0);
  endtask

  // ---- Activity -------------------------------------------------------------------------------
  // Every device and bridge model reports no activity (QACTIVE low, PACTIVE asking OFF only).
  function void all_inactive();
    for (int d = 0; d < NUM_PD; d++) for (int s = 0; s < NUM_SLOT; s++) set_slot_act(d, s, -1);
    for (int b = 0; b < NUM_BRIDGE; b++) set_brg_act(b, 1'b0);
  endfunction

  // Activity of slot s of d: -1 none; for a Q-Channel model any m >= 0 is QACTIVE high; for a
  // P-Channel model PACTIVE has bit m set.
  function void set_slot_act(int unsigned d, int unsigned s, int m);
    env.drv.qdev[d][s].active_rand = 1'b0;
    env.drv.pdev[d][s].active_rand = 1'b0;
    env.drv.qdev[d][s].active_val  = (m >= 0);
    env.drv.pdev[d][s].active_val  = (m >= 0) ? (4'b0001 << m) : 4'b0001;
  endfunction

  function void set_brg_act(int unsigned b, bit a);
    env.drv.brg[b].active_rand = 1'b0;
    env.drv.brg[b].active_val  = a;
  endfunction

  function logic [1:0] slot_type(int unsigned d, int unsigned s);
    logic [31:0] v;
    v = env.regs.get_rw(env.regs.pd_addr(d, PdSlot));
    return v[2*s+:2];
  endfunction

  // ---- Waits ----------------------------------------------------------------------------------
  // Waits until d is settled at mode m at the pins; fails after timeout cycles.
  task wait_mode(int unsigned d, int m, string what, int unsigned timeout = 5000);
    int unsigned n;
    n = 0;
    while (!(env.mon.rec[d] == null && env.mon.settled[d] == m) && n < timeout) begin
      env.wait_cycles(1);
      n++;
    end
    check(env.mon.rec[d] == null && env.mon.settled[d] == m, $sformatf(
          "%s: PD%0d not settled at %s after %0d cycles (settled %0d)",
          what,
          d,
          arp_dom_record::mode_name(
              m
          ),
          timeout,
          env.mon.settled[d]
          ));
  endtask

  // Waits for the first cycle with every Q-Channel slot of d at QREQn level lvl (or any slot,
  // when all is 0); returns the cycle count, or -1 after timeout cycles.
  task wait_qreqn(int unsigned d, bit lvl, bit all, int unsigned timeout, output int n);
    bit hit;
    n = 0;
    forever begin
      hit = all;
      for (int s = 0; s < NUM_SLOT; s++) begin
        if (slot_type(d, s) != SlotQ) continue;
        if (all && env.pmu_vif.dev_qreqn[d][s] !== lvl) hit = 1'b0;
        if (!all && env.pmu_vif.dev_qreqn[d][s] === lvl) hit = 1'b1;
      end
      if (hit) return;
      if (n >= timeout) begin
        n = -1;
        return;
      end
      env.wait_cycles(1);
      n++;
    end
  endtask
endclass
