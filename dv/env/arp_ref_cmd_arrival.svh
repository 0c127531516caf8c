// Reference model, command arrival: every register command in APB order with its issue and
// completion cycles and the latest cycle it can have reached the aon_clk side. A posted command
// arrives between ARR_MIN and ARR_MAX cycles after its APB completion, behind every earlier
// command (one per cycle); a PD_REQ to a full queue waits until that queue pops (the request
// QDEPTH before it left some state's queue, plus the domain's completion lag); a later read or
// checked write completes only after every earlier command arrived. Also the register port check:
// a posted write that meets APB wait states while no PD_REQ could have found its queue full.
class arp_ref_cmd_arrival;

  localparam longint INF = 64'h3FFF_FFFF_FFFF_FFFF;
  // A posted command's effect at the aon_clk side: the specification's 4 (5 with a late
  // synchronizer) aon_clk edges after the FIFO push, with the monitor's sampling on either side
  localparam int ARR_MIN = 2;
  localparam int ARR_MAX = 8;
  // After a PD_REQ stalled on a full queue is taken, the longest time until the APB side sees
  // room in the command FIFO: the register block's figure for a push to be seen freed (write
  // pointer synchronizer, pop, read pointer synchronizer: 27.5 ns), 6 aon_clk cycles; writes that
  // keep coming in that time extend it (each one may find the FIFO full again)
  localparam int FIFO_DRAIN = 6;

  arp_ref_model m;

  // Commands in APB order: issue and completion cycles, latest arrival, and for a PD_REQ the
  // domain and the request that must have left the queue before it fits
  longint cmd_issue[$];
  longint cmd_done[$];
  longint cmd_hi[$];
  longint cmd_cap[$];  // a later read completed at this cycle: the command arrived before
  int cmd_dom[$];
  int cmd_dep[$];  // request index of the domain that must have popped first; -1 none
  bit cmd_stall[$];  // a PD_REQ that may have found its queue full
  int first_open_cmd;  // commands before it have a final latest arrival
  longint busy_until;  // the command FIFO may be full until this cycle (a queue was full)
  int cur_cmd;  // number of the command in progress on APB, -1 none
  int n_wait_err;
  // Latest arrival of every open command, in APB order, recomputed when an input changed.
  bit arr_dirty;

  function new(arp_ref_model m);
    this.m = m;
  endfunction

  function void reset();
    cmd_issue.delete();
    cmd_done.delete();
    cmd_hi.delete();
    cmd_cap.delete();
    cmd_dom.delete();
    cmd_dep.delete();
    cmd_stall.delete();
    first_open_cmd = 0;
    busy_until     = -1;
    cur_cmd        = -1;
  endfunction

  function int new_cmd(int dom);
    int n;
    n = cmd_issue.size();
    cmd_issue.push_back(m.now);
    cmd_done.push_back(INF);
    cmd_hi.push_back(INF);
    cmd_cap.push_back(INF);
    cmd_dom.push_back(dom);
    cmd_dep.push_back(-1);
    cmd_stall.push_back(1'b0);
    cur_cmd   = n;
    arr_dirty = 1'b1;
    return n;
  endfunction

  function longint cmd_lo(int n);
    return cmd_issue[n] + ARR_MIN;
  endfunction

  // The command in progress on APB completed (posted, read or checked): its FIFO push.
  function void cmd_completed(int unsigned waits, bit posted, bit is_read);
    int n;
    n = cur_cmd;
    if (n < 0) return;
    cur_cmd     = -1;
    cmd_done[n] = m.now;
    arr_dirty   = 1'b1;
    update_arrivals();
    if (!is_read) begin
      if (posted && waits > 0 && cmd_issue[n] > busy_until) begin
        n_wait_err++;
        m.err($sformatf(
              "posted write (command %0d) took %0d APB wait states while every queue had room",
              n,
              waits
              ));
      end
    end else begin
      // A read or checked write executes after every earlier command left the FIFO
      for (int k = first_open_cmd; k < n; k++) if (cmd_cap[k] > m.now) cmd_cap[k] = m.now;
      arr_dirty = 1'b1;
    end
    if (cmd_issue[n] <= busy_until && busy_until < INF && m.now + FIFO_DRAIN > busy_until) begin
      busy_until = m.now + FIFO_DRAIN;
    end
    update_arrivals();
  endfunction

  // The command in progress was abandoned by an APB reset: it may or may not have been pushed.
  function void cmd_aborted();
    if (cur_cmd < 0) return;
    cmd_done[cur_cmd] = m.now;
    cur_cmd           = -1;
    arr_dirty         = 1'b1;
    update_arrivals();
  endfunction

  function void update_arrivals();
    if (arr_dirty) begin
      arr_dirty = 1'b0;
      recompute_arrivals();
    end
    while (first_open_cmd < cmd_issue.size() && cmd_hi[first_open_cmd] != INF &&
           cmd_hi[first_open_cmd] < m.now) begin
      first_open_cmd++;
    end
  endfunction

  function void recompute_arrivals();
    longint prev;
    prev = (first_open_cmd > 0) ? cmd_hi[first_open_cmd-1] : -1;
    for (int n = first_open_cmd; n < cmd_issue.size(); n++) begin
      longint hi;
      hi = (cmd_done[n] == INF) ? INF : cmd_done[n] + ARR_MAX;
      if (prev >= hi) hi = (prev == INF) ? INF : prev + 1;
      if (cmd_dep[n] >= 0 && cmd_dom[n] >= 0) begin
        longint dt;
        dt = m.doms.req_done_t[cmd_dom[n]][cmd_dep[n]];
        dt = (dt == INF) ? INF : dt + m.timing.lag(cmd_dom[n]) + 1;
        if (dt > hi) hi = dt;
        // The request may have found the queue full: the FIFO may fill behind it
        if (dt != INF && dt >= cmd_lo(n)) cmd_stall[n] = 1'b1;
        if (dt == INF) cmd_stall[n] = 1'b1;
      end
      if (cmd_cap[n] < hi) hi = cmd_cap[n];
      cmd_hi[n] = hi;
      if (cmd_stall[n]) begin
        if (hi == INF) busy_until = INF;
        else if (busy_until == INF || hi + FIFO_DRAIN > busy_until) busy_until = hi + FIFO_DRAIN;
      end
      prev = hi;
    end
    if (busy_until == INF) begin
      // Recompute the bound once no stalled command is open any more
      bit open_stall;
      open_stall = 1'b0;
      for (int n = first_open_cmd; n < cmd_issue.size(); n++) begin
        if (cmd_stall[n] && cmd_hi[n] == INF) open_stall = 1'b1;
      end
      if (!open_stall) begin
        busy_until = -1;
        for (int n = 0; n < cmd_issue.size(); n++) begin
          if (cmd_stall[n] && cmd_hi[n] + FIFO_DRAIN > busy_until)
            busy_until = cmd_hi[n] + FIFO_DRAIN;
          if (cmd_issue[n] <= busy_until && cmd_done[n] != INF &&
              cmd_done[n] + FIFO_DRAIN > busy_until) begin
            busy_until = cmd_done[n] + FIFO_DRAIN;
          end
        end
      end
    end
  endfunction

  function longint req_hi(int n);
    return cmd_hi[n];
  endfunction
endclass
