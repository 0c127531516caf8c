// Drives the dependency matrix: checked row writes (valid/ready, then wait for the response
// pulse) and random need_on / is_on levels every cycle.
class dep_driver;
  virtual dep_if vif;
  int unsigned   num_pd;
  int unsigned   in_change_pct = 30;  // chance per cycle that need_on / is_on change at all
  bit            inputs_run    = 1'b0;
  int unsigned   done_wait_max = 64;  // bound on the response after the handshake

  function new(virtual dep_if vif, int unsigned num_pd);
    this.vif    = vif;
    this.num_pd = num_pd;
  endfunction

  function bit [31:0] mask();
    return (num_pd == 32) ? 32'hFFFF_FFFF : ((32'd1 << num_pd) - 1);
  endfunction

  task idle();
    vif.cb.wr      <= '0;
    vif.cb.need_on <= '0;
    vif.cb.is_on   <= '0;
  endtask

  // Random need_on / is_on until inputs_run is cleared.
  task run_inputs();
    inputs_run = 1'b1;
    while (inputs_run) begin
      @(vif.cb);
      if (dep_util::urange(0, 99) < in_change_pct) begin
        bit [31:0] n = $urandom;
        bit [31:0] o = $urandom;
        // Bias towards sparse or dense patterns so that AND / OR reductions toggle.
        case (dep_util::urange(
            0, 3
        ))
          0:       n &= $urandom;
          1:       o |= $urandom;
          default: ;
        endcase
        vif.cb.need_on <= n & mask();
        vif.cb.is_on   <= o & mask();
      end
    end
  endtask

  // One checked row write. Returns the response (error bit) and the handshake/response cycles.
  task write_row(int unsigned child, bit [31:0] parents, output bit err, output bit timed_out);
    arp_pkg::arp_dep_wr_t w;
    int unsigned          n;
    w.valid   = 1'b1;
    w.child   = arp_pkg::PD_IDX_W'(child);
    w.parents = parents & mask();
    vif.cb.wr <= w;
    timed_out = 1'b0;
    err       = 1'b0;
    n         = 0;
    do begin
      @(vif.cb);
      n++;
      if (n > done_wait_max) begin
        dep_util::fail($sformatf("write of row %0d never accepted (wr_ready low)", child));
        vif.cb.wr <= '0;
        timed_out = 1'b1;
        return;
      end
    end while (!vif.cb.wr_ready);
    vif.cb.wr <= '0;
    n = 0;
    do begin
      @(vif.cb);
      n++;
      if (n > done_wait_max) begin
        dep_util::fail($sformatf("no response to the write of row %0d", child));
        timed_out = 1'b1;
        return;
      end
    end while (!vif.cb.rsp.done);
    err = vif.cb.rsp.error;
  endtask
endclass
