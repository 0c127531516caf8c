// Directed test of a software move and a hardware sleep, with expectations taken from the
// specification's system power-state section besides the model's comparison in every cycle:
// a move to an all-ON row completes with MOVE_DONE and releases the domains; a sleep request
// enters the all-OFF sleep row and raises the acknowledge only once every domain is OFF; the
// domains stay held while asleep; a wake input changes the system targets one cycle after it is
// sampled and the acknowledge falls once every domain is back ON, with the wake cause; a sleep
// request while the wake input is still high reverses the entry at once (acknowledge high, cause
// wake, no sleep entry counted).
class sys_test_sleep extends sys_test_base;
  localparam int unsigned W_MOVE = 0;
  localparam int unsigned W_ACK_HI = 1;
  localparam int unsigned W_ACK_LO = 2;

  function new(virtual sys_if vif);
    super.new(vif);
  endfunction

  virtual function bit cond(int unsigned what);
    unique case (what)
      W_MOVE:   return vif.evt.move_done;
      W_ACK_HI: return vif.sleep_ack;
      W_ACK_LO: return !vif.sleep_ack;
      default:  return 1'b0;
    endcase
  endfunction

  virtual task run();
    logic        [MAX_PD-1:0] all;
    int unsigned              lat;
    int unsigned              limit;
    reset_dut();
    all   = pd_all();
    // A domain's transition lasts at most 8 cycles; a move of every domain in parallel, with the
    // controller's two cycles, stays well inside 40
    limit = 40;
    for (int d = 0; d < m.num_pd; d++) vif.b_dly[d] = 8'($urandom_range(7));
    // Row 0: every domain ON, wakes to itself; row 1: every domain OFF, wakes to row 0
    vif.row[0].mask = all;
    vif.row[1].mask = all;
    for (int d = 0; d < m.num_pd; d++) begin
      vif.row[0].mode[d] = MODE_ON;
      vif.row[1].mode[d] = MODE_OFF;
    end
    vif.row[0].wake_row  = 3'd0;
    vif.row[1].wake_row  = 3'd0;
    vif.row[0].dvfs_mask = 4'b0001;
    vif.row[0].opp[0]    = 4'd1;
    vif.cfg.sleep_en     = 1'b1;
    vif.cfg.sleep_row    = 3'd1;
    vif.cfg.wake_en[0]   = 1'b1;
    cycle();

    // Software move to row 0
    vif.cmd.valid = 1'b1;
    vif.cmd.row   = 3'd0;
    cycle();
    if (!(vif.dvfs_v[0] && vif.dvfs_opp[0] == 4'd1)) err("row 0's DVFS point not requested");
    wait_for(W_MOVE, limit, "MOVE_DONE of row 0");
    if (!all_at(MODE_ON, all)) err("a domain is not ON after the move to row 0");
    cycle();
    for (int d = 0; d < m.num_pd; d++)
      if (vif.tgt[d].valid) err("domain held after a move without HOLD");
    if (vif.sts.cur_row != 3'd0) err("current row is not 0");

    // Sleep entry
    vif.sleep_req = 1'b1;
    wait_for(W_ACK_HI, limit, "the acknowledge after the sleep request");
    if (!all_at(MODE_OFF, all)) err("acknowledge high before every domain is OFF");
    if (vif.sts.sleep_cnt != 16'd1) err("sleep entry not counted");
    repeat (20) begin
      cycle();
      if (!vif.sleep_ack) err("acknowledge fell while asleep");
    end
    for (int d = 0; d < m.num_pd; d++) begin
      if (!vif.tgt[d].valid || vif.tgt[d].mode != MODE_OFF) err("domain not held OFF while asleep");
    end

    // Wake: the system targets change one cycle after the wake input is sampled
    vif.wake[0] = 1'b1;
    cycle();
    lat = 1;
    while (!(vif.tgt[0].valid && vif.tgt[0].mode == MODE_ON) && lat < 10) begin
      cycle();
      lat++;
    end
    if (lat != 1) err($sformatf("system target changed %0d cycles after the wake, not 1", lat));
    wait_for(W_ACK_LO, limit, "the acknowledge's fall after the wake");
    if (!all_at(MODE_ON, all)) err("acknowledge fell before every domain is ON");
    if (vif.sts.cause != 5'b0_0001)
      err($sformatf("wake cause %b, not the wake input", vif.sts.cause));
    cycle();
    for (int d = 0; d < m.num_pd; d++) if (vif.tgt[d].valid) err("domain held after the wake");
    vif.sleep_req = 1'b0;
    repeat (4) cycle();

    // A sleep request with the wake input still high: the entry is reversed at once
    vif.sleep_req = 1'b1;
    wait_for(W_ACK_HI, limit, "the acknowledge of the reversed entry");
    if (vif.sts.sleep_cnt != 16'd1) err("a reversed entry was counted as a sleep entry");
    if (!vif.sts.exit) err("a reversed entry is not exiting");
    wait_for(W_ACK_LO, limit, "the end of the reversed entry's exit");
    if (!all_at(MODE_ON, all)) err("a domain is not ON after the reversed entry");
    vif.sleep_req = 1'b0;
    vif.wake[0]   = 1'b0;
    repeat (4) cycle();
    if (m.n_reverse != 1 || m.n_sleep != 1 || m.n_wake != 2)
      err("model did not follow the scenario");
  endtask
endclass
