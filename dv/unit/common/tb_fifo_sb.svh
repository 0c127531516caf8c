// Reference model of the asynchronous FIFO: a queue of the accepted writes. Checks every read
// against the queue head (no loss, duplication or reordering), that no write is accepted beyond
// DEPTH entries, that rvalid is never high with the model empty, and that the flags are not
// pessimistic beyond the synchronizer latency: wready may be low only while the occupancy counted
// with the reads delayed by the bound is DEPTH, rvalid may be low only while the occupancy
// counted with the writes delayed by the bound is zero.
class tb_fifo_sb;
  string name;
  int unsigned depth;
  logic [31:0] q[$];
  longint n_push;
  longint n_pop;
  longint max_occ;
  longint n_wr;  // writes since the last reset
  longint n_rd;  // reads since the last reset
  longint n_rd_old;  // reads older than the write-side bound
  longint n_wr_old;  // writes older than the read-side bound
  longint rd_times[$];  // times of the reads not yet older than the bound
  longint wr_times[$];
  longint wper_ps;
  longint rper_ps;
  longint n_full_seen;  // write-side cycles with the model full
  longint n_empty_seen;  // read-side cycles with rvalid low and the model empty

  function new(string name, int unsigned depth);
    this.name    = name;
    this.depth   = depth;
    n_push       = 0;
    n_pop        = 0;
    max_occ      = 0;
    n_full_seen  = 0;
    n_empty_seen = 0;
    flush(0);
  endfunction

  function void flush(longint t);
    q.delete();
    n_wr     = 0;
    n_rd     = 0;
    n_rd_old = 0;
    n_wr_old = 0;
    rd_times.delete();
    wr_times.delete();
  endfunction

  // Bound from a change on one side to the flag on the other side: one source-side register
  // stage plus the two-flop synchronizer (two to three edges) and one registered flag, with one
  // edge of margin on each side.
  function longint bound_w();
    return 2 * rper_ps + 5 * wper_ps;
  endfunction

  function longint bound_r();
    return 2 * wper_ps + 5 * rper_ps;
  endfunction

  // Write-side sample at a wclk rising edge, out of reset.
  function void write_edge(bit wvalid, bit wready, logic [31:0] wdata);
    longint t = now_ps();
    if (q.size() >= depth) n_full_seen++;
    while (rd_times.size() != 0 && t - rd_times[0] > bound_w()) begin
      void'(rd_times.pop_front());
      n_rd_old++;
    end
    if (!wready && n_wr - n_rd_old < depth)
      check_fail($sformatf(
                 "%s: wready low with %0d of %0d entries (%0d counting only reads %0d ps old)",
                 name,
                 q.size(),
                 depth,
                 n_wr - n_rd_old,
                 bound_w()
                 ));
    if (wvalid && wready) begin
      if (q.size() >= depth)
        check_fail($sformatf("%s: write accepted with the FIFO full (%0d entries)", name, q.size()
                   ));
      q.push_back(wdata);
      wr_times.push_back(t);
      n_wr++;
      n_push++;
      if (q.size() > max_occ) max_occ = q.size();
    end
  endfunction

  // Read-side sample at an rclk rising edge, out of reset.
  function void read_edge(bit rvalid, bit rready, logic [31:0] rdata);
    longint t = now_ps();
    if (!rvalid && q.size() == 0) n_empty_seen++;
    while (wr_times.size() != 0 && t - wr_times[0] > bound_r()) begin
      void'(wr_times.pop_front());
      n_wr_old++;
    end
    if (!rvalid && n_wr_old - n_rd > 0)
      check_fail($sformatf(
                 "%s: rvalid low with %0d entries (%0d counting only writes %0d ps old)",
                 name,
                 q.size(),
                 n_wr_old - n_rd,
                 bound_r()
                 ));
    if (rvalid) begin
      if (q.size() == 0) begin
        check_fail($sformatf("%s: rvalid high with the FIFO empty (rdata %0h)", name, rdata));
        return;
      end
      n_checked++;
      if (rdata !== q[0])
        check_fail($sformatf("%s: rdata %0h, expected head %0h (read %0d)", name, rdata, q[0], n_pop
                   ));
      if (rready) begin
        void'(q.pop_front());
        rd_times.push_back(t);
        n_rd++;
        n_pop++;
      end
    end
  endfunction

endclass
