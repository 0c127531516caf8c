// Read side of the asynchronous FIFO bench: drives rready with random stalls (the ready
// probability changes every few tens of cycles) and samples every rclk edge for the scoreboard.
class tb_fifo_reader;
  virtual tb_fifo_if vif;
  tb_fifo_sb         sb;
  bit                enable;
  bit                sample;
  bit                drain;  // ready every cycle
  int unsigned       p_ready;  // percent
  int unsigned       left;

  function new(virtual tb_fifo_if vif, tb_fifo_sb sb);
    this.vif = vif;
    this.sb  = sb;
    enable   = 1'b0;
    sample   = 1'b0;
    drain    = 1'b0;
    p_ready  = 50;
    left     = 0;
  endfunction

  function void pick_profile();
    int unsigned r = $urandom % 4;
    p_ready = (r == 0) ? 100 : (r == 1) ? 70 : (r == 2) ? 25 : 4;
    left    = urand_range(16, 300);
  endfunction

  task drive();
    forever begin
      @(posedge vif.rclk);
      if (left == 0) pick_profile();
      else left--;
      if (!vif.rrst_n || !enable) vif.rready <= 1'b0;
      else vif.rready <= drain || (($urandom % 100) < p_ready);
    end
  endtask

  task monitor();
    forever begin
      @(posedge vif.rclk);
      if (sample && vif.wrst_n && vif.rrst_n) begin
        if ($isunknown(vif.rvalid)) check_fail($sformatf("%s: rvalid unknown", sb.name));
        else if (vif.rvalid && $isunknown(vif.rdata))
          check_fail($sformatf("%s: rdata unknown with rvalid", sb.name));
        else sb.read_edge(vif.rvalid, vif.rready, vif.rdata);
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
