// Directed test of partial entries: a domain denied during a sleep entry leaves it. Holding
// (PARTIAL_BACK clear): the acknowledge rises with the others OFF, SYS_PARTIAL names the domain,
// the PARTIAL event is raised and the partial entry counted; the denied domain stays at its mode
// and is no longer held. Returning (PARTIAL_BACK set): the acknowledge rises and the exit to the
// wake row starts at once with wake cause [20]; the acknowledge falls once every domain is ON.
// A SYS_CMD during the handshake is refused (CMD_ERR), and one with a row past the table too.
class sys_test_partial extends sys_test_base;
  localparam int unsigned W_ACK_HI = 1;
  localparam int unsigned W_ACK_LO = 2;
  localparam int unsigned W_MOVE = 3;

  function new(virtual sys_if vif);
    super.new(vif);
  endfunction

  virtual function bit cond(int unsigned what);
    unique case (what)
      W_ACK_HI: return vif.sleep_ack;
      W_ACK_LO: return !vif.sleep_ack;
      W_MOVE:   return vif.evt.move_done;
      default:  return 1'b0;
    endcase
  endfunction

  task entry_with_deny(bit back);
    int unsigned den;
    den                  = 1;  // the denied domain
    vif.cfg.partial_back = back;
    seen                 = '0;
    vif.b_deny[den]      = 1'b1;
    vif.sleep_req        = 1'b1;
    wait_for(W_ACK_HI, 60, "the acknowledge of the partial entry");
    vif.b_deny[den] = 1'b0;
    if (!vif.sts.partial[den]) err("SYS_PARTIAL does not name the denied domain");
    for (int d = 0; d < m.num_pd; d++) begin
      if (d != den && vif.sts.partial[d]) err($sformatf("SYS_PARTIAL names domain %0d", d));
    end
    if (back) begin
      // The return holds every domain of the wake row again, the denied one included
      if (!vif.sts.exit || vif.sts.cause != 5'b1_0000) err("no return with cause [20]");
      wait_for(W_ACK_LO, 60, "the end of the return");
      if (!all_at(MODE_ON, pd_all())) err("a domain is not ON after the return");
    end else begin
      if (vif.sts.exit) err("holding partial entry is exiting");
      if (vif.tgt[den].valid) err("the denied domain is still held");
      for (int d = 0; d < m.num_pd; d++) begin
        if (d != den && vif.pd_sts[d].cur_mode != MODE_OFF) err("a domain is not OFF");
      end
      if (vif.pd_sts[den].cur_mode != MODE_ON) err("the denied domain left ON");
      // A command during the handshake is refused
      vif.cmd.valid = 1'b1;
      vif.cmd.row   = 3'd0;
      cycle();
      cycle();
      vif.wake[0] = 1'b1;
      wait_for(W_ACK_LO, 60, "the end of the wake after the partial entry");
      vif.wake[0] = 1'b0;
      if (!seen.cmd_err) err("a command during the handshake was not refused");
    end
    if (!seen.partial) err("no PARTIAL event");
    vif.sleep_req = 1'b0;
    repeat (4) cycle();
  endtask

  virtual task run();
    logic [MAX_PD-1:0] all;
    reset_dut();
    all = pd_all();
    for (int d = 0; d < m.num_pd; d++) vif.b_dly[d] = 8'd2;
    vif.row[0].mask = all;
    vif.row[1].mask = all;
    for (int d = 0; d < m.num_pd; d++) begin
      vif.row[0].mode[d] = MODE_ON;
      vif.row[1].mode[d] = MODE_OFF;
    end
    vif.cfg.sleep_en   = 1'b1;
    vif.cfg.sleep_row  = 3'd1;
    vif.cfg.wake_en[0] = 1'b1;
    cycle();
    vif.cmd.valid = 1'b1;
    vif.cmd.row   = 3'd0;
    cycle();
    wait_for(W_MOVE, 40, "MOVE_DONE of row 0");
    // A row past the table is refused (Bring-up has 4 rows; Phone's 8 rows leave none)
    if (m.num_row < MAX_SYS_ROW) begin
      seen          = '0;
      vif.cmd.valid = 1'b1;
      vif.cmd.row   = 3'(m.num_row);
      cycle();
      cycle();
      if (!seen.cmd_err) err("a command with a row past the table was not refused");
    end
    entry_with_deny(1'b0);
    if (vif.sts.part_cnt != 16'd1) err("partial entry not counted");
    entry_with_deny(1'b1);
    if (vif.sts.part_cnt != 16'd2) err("second partial entry not counted");
  endtask
endclass
