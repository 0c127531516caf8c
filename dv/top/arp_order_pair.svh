// A command and the read of a status right behind it (specification: registers, access classes,
// "Read behind a command"), timed on APB and at the register block's aon-side ports (the command
// order probe, arp_ord_probe_pkg). The test writes the command through its usual helper (which
// keeps the models informed) between start() and read_behind(), with no time passing after the
// command's transfer; read_behind() then reads at once and checks, for the pair:
// - on APB, the two transfers back to back: the read's setup phase in the cycle in which the
//   command's transfer completed;
// - in aon_clk, the read the next command the dispatcher took after the command, and at the
//   command FIFO's head by the command's execute cycle (the cycle after its pop), so that only
//   the hold of the ordering rule separates the two;
// - the ordering rule: the read's execute cycle (its response's entry into the response FIFO
//   less two cycles) at least five cycles after the command's; and the rule's bound: the hold
//   adds at most four cycles, so with the read waiting at the head the gap is exactly five;
// - for a unit range, the range's write strobe in the command's execute cycle and its read
//   strobe in the read's; for a PD_REQ, the policy queue push in the command's execute cycle.
// The status value itself is checked by the caller, against the specification.
class arp_order_pair;
  localparam logic [15:0] UnitBase = 16'h2000;
  localparam int unsigned RangeSec = 3;  // served inside the register block: no strobe port
  localparam int unsigned MinGap = 5;  // the ordering rule: read at t + 5 at the earliest

  arp_env      env;
  string       name;
  int unsigned n_pairs;
  int unsigned n_errors;
  int unsigned gap_hist[int];  // read execute cycle less command execute cycle: count

  function new(arp_env env, string name);
    this.env  = env;
    this.name = name;
    n_pairs   = 0;
    n_errors  = 0;
  endfunction

  function void fail(string msg);
    n_errors++;
    $error("ORDER %s: %s", name, msg);
  endfunction

  // Before the command's transfer: the probe records from now on
  function void start();
    if (!arp_ord_probe_pkg::present) fail("the command order probe is not bound (test bench)");
    arp_ord_probe_pkg::q.delete();
    arp_ord_probe_pkg::on = 1'b1;
  endfunction

  // Right after the command's transfer to waddr: reads raddr at once (mchk: compare with the
  // reference model where it predicts the register), then checks the pair's timing.
  // gap: the read's execute cycle less the command's (-1 when not found).
  task read_behind(logic [15:0] waddr, logic [15:0] raddr, output logic [31:0] data, output int gap,
                   input string what, input bit mchk = 1'b1);
    arp_apb_txn tw;
    arp_apb_txn tr;
    tw = env.apb.last;
    env.read(raddr, data, mchk);
    tr                    = env.apb.last;
    arp_ord_probe_pkg::on = 1'b0;
    n_pairs++;
    gap = -1;
    if (tw == null || !tw.write || tw.addr != waddr) begin
      fail($sformatf(
           "%s: the transfer before the read is not the command to 0x%04h (test error)", what, waddr
           ));
      return;
    end
    if (tr == tw || tr.write || tr.addr != raddr) begin
      fail($sformatf("%s: the read of 0x%04h did not complete (test error)", what, raddr));
      return;
    end
    if (tw.err || tr.err) begin
      fail($sformatf("%s: PSLVERR on the command (%0b) or the read (%0b)", what, tw.err, tr.err));
      return;
    end
    if (tr.t_done - tr.waits != tw.t_done + 2) begin
      fail($sformatf(
           {
             "%s: not back to back on APB: command completed in apb_clk cycle %0d, ",
             "read's first access cycle %0d"
           },
           what,
           tw.t_done,
           tr.t_done - tr.waits
           ));
    end
    gap = timing(waddr, raddr, what);
  endtask

  // The pair at the register block's ports; returns the execute gap (-1 when not found)
  function int timing(logic [15:0] waddr, logic [15:0] raddr, string what);
    longint pw;  // pop of the command
    longint ha;  // first cycle with the read at the FIFO head
    longint pr;  // pop of the read
    longint rs;  // the read's response into the response FIFO
    longint ew;
    longint er;
    longint sw;
    longint sr;
    int     i;
    int     n;
    pw = -1;
    ha = -1;
    pr = -1;
    rs = -1;
    sw = -1;
    sr = -1;
    n  = arp_ord_probe_pkg::q.size();
    // The read's pop, and the command popped last before it
    for (i = 0; i < n && pr < 0; i++) begin
      arp_ord_probe_pkg::smp_t s;
      s = arp_ord_probe_pkg::q[i];
      if (s.pop && !s.head_wr && s.head_addr == raddr) pr = s.cyc;
      else if (s.pop) begin
        pw = s.head_wr && s.head_addr == waddr ? s.cyc : -2 - longint'(s.head_addr);
      end
    end
    if (pr < 0) begin
      fail($sformatf("%s: the read of 0x%04h was not seen taken from the FIFO", what, raddr));
      return -1;
    end
    if (pw < 0) begin
      fail($sformatf(
           "%s: the command taken before the read of 0x%04h is not the write to 0x%04h %s",
           what,
           raddr,
           waddr,
           pw == -1 ? "(none seen)" : $sformatf(
               "(0x%04h)", 16'(-2 - pw)
           )
           ));
      return -1;
    end
    ew = pw + 1;
    // The read at the head from the cycle after the command's pop; its response
    foreach (arp_ord_probe_pkg::q[j]) begin
      arp_ord_probe_pkg::smp_t s;
      s = arp_ord_probe_pkg::q[j];
      if (s.cyc <= pw) continue;
      if (ha < 0 && s.head_vld && !s.head_wr && s.head_addr == raddr) ha = s.cyc;
      if (s.cyc > pr && rs < 0 && s.rsp) rs = s.cyc;
    end
    if (rs < 0) begin
      fail($sformatf("%s: the read of 0x%04h was not seen answered", what, raddr));
      return -1;
    end
    er = rs - 2;
    // Unit range strobes and the policy queue push, against the execute cycles
    foreach (arp_ord_probe_pkg::q[j]) begin
      arp_ord_probe_pkg::smp_t s;
      int unsigned             rw;
      int unsigned             rr;
      s  = arp_ord_probe_pkg::q[j];
      rw = (waddr - UnitBase) >> 10;
      rr = (raddr - UnitBase) >> 10;
      if (s.cyc < pw) continue;
      if (waddr >= UnitBase && rw != RangeSec && sw < 0 && s.sub_wr[rw] &&
          s.sub_addr[rw] == waddr[9:0])
        sw = s.cyc;
      if (raddr >= UnitBase && rr != RangeSec && sr < 0 && s.sub_rd[rr] &&
          s.sub_addr[rr] == raddr[9:0])
        sr = s.cyc;
      if (waddr[15:11] == 5'b00001 && waddr[5:0] == 6'h00 && sw < 0 && s.push[waddr[10:6]])
        sw = s.cyc;
    end
    if ((waddr >= UnitBase && (waddr - UnitBase) >> 10 != RangeSec) ||
        (waddr[15:11] == 5'b00001 && waddr[5:0] == 6'h00)) begin
      if (sw != ew) begin
        fail($sformatf(
             "%s: the command's strobe or push in cycle %0d, its execute cycle %0d", what, sw, ew));
      end
    end
    if (raddr >= UnitBase && (raddr - UnitBase) >> 10 != RangeSec && sr != er) begin
      fail($sformatf("%s: the read's strobe in cycle %0d, its execute cycle %0d", what, sr, er));
    end
    if (ha > ew) begin
      fail($sformatf(
           {
             "%s: the read reached the FIFO head %0d cycles after the command's ",
             "execute cycle (not right behind it in aon_clk)"
           },
           what,
           ha - ew
           ));
    end
    if (er < ew + MinGap) begin
      fail($sformatf(
           {
             "%s: the read executed %0d cycles after the command (the ordering ",
             "rule: %0d at the earliest)"
           },
           what,
           er - ew,
           MinGap
           ));
    end
    // Without the hold the read would execute in the cycle after it reached the head
    if (ha >= 0) begin
      longint bound;
      bound = (ha + 1 > ew + MinGap) ? ha + 1 : ew + MinGap;
      if (er > bound) begin
        fail($sformatf(
             {
               "%s: the read executed %0d cycles after the command, %0d after it ",
               "reached the FIFO head (the rule holds it to %0d cycles after the ",
               "command at most)"
             },
             what,
             er - ew,
             er - ha,
             bound - ew
             ));
      end
    end
    if (!gap_hist.exists(int'(er - ew))) gap_hist[int'(er-ew)] = 0;
    gap_hist[int'(er-ew)]++;
    $display("ORDER %s: %s: command 0x%04h executed in cycle %0d, read 0x%04h at the head %0d, %s",
             name, what, waddr, ew, raddr, ha - ew,
             $sformatf("executed %0d cycles after the command", er - ew));
    return int'(er - ew);
  endfunction

  function void report();
    string s;
    s = "";
    foreach (gap_hist[g]) s = {s, $sformatf(" gap %0d: %0d", g, gap_hist[g])};
    $display("ORDER SUMMARY %s: %0d pairs, %0d timing errors;%s", name, n_pairs, n_errors, s);
  endfunction
endclass
