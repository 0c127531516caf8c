// Write side of the asynchronous FIFO bench: drives wvalid/wdata with random gaps (the valid
// probability changes every few tens of cycles, from back-to-back to sparse), holds the data
// stable until accepted, and samples every wclk edge for the scoreboard.
class tb_fifo_writer;
  virtual tb_fifo_if        vif;
  tb_fifo_sb                sb;
  logic              [31:0] mask;
  bit                       enable;  // issue writes
  bit                       sample;  // feed the scoreboard (both ends out of reset)
  longint                   n_target;  // writes to issue while enabled
  longint                   n_sent;
  int unsigned              p_valid;  // percent
  int unsigned              left;  // cycles before the next change of p_valid

  function new(virtual tb_fifo_if vif, tb_fifo_sb sb, int unsigned width);
    this.vif = vif;
    this.sb  = sb;
    mask     = (width >= 32) ? '1 : ((32'd1 << width) - 1);
    enable   = 1'b0;
    sample   = 1'b0;
    n_target = 0;
    n_sent   = 0;
    p_valid  = 50;
    left     = 0;
  endfunction

  function void pick_profile();
    int unsigned r = $urandom % 4;
    p_valid = (r == 0) ? 100 : (r == 1) ? 75 : (r == 2) ? 30 : 5;
    left    = urand_range(16, 300);
  endfunction

  task drive();
    bit accepted;
    forever begin
      @(posedge vif.wclk);
      accepted = vif.wvalid && vif.wready && vif.wrst_n;
      if (accepted) n_sent++;
      if (left == 0) pick_profile();
      else left--;
      if (!vif.wrst_n || !enable) begin
        vif.wvalid <= 1'b0;
      end else if (!vif.wvalid || accepted) begin
        if (n_sent < n_target && ($urandom % 100) < p_valid) begin
          vif.wvalid <= 1'b1;
          vif.wdata  <= $urandom & mask;
        end else begin
          vif.wvalid <= 1'b0;
        end
      end
    end
  endtask

  task monitor();
    forever begin
      @(posedge vif.wclk);
      if (sample && vif.wrst_n && vif.rrst_n) begin
        if ($isunknown(vif.wready)) check_fail($sformatf("%s: wready unknown", sb.name));
        else sb.write_edge(vif.wvalid, vif.wready, vif.wdata);
      end
    end
  endtask

  function void start();
    fork
      drive();
      monitor();
    join_none
  endfunction

endclass
