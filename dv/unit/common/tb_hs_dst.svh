// Destination side of the handshake crossing bench: dst_ready with random stalls; checks every
// destination edge: dst_valid and dst_data known, a presented transfer stays presented with the
// same data until taken, and each transfer matches the scoreboard.
class tb_hs_dst;
  virtual tb_hs_if vif;
  tb_hs_sb         sb;
  bit              enable;
  bit              sample;
  bit              drain;
  int unsigned     p_ready;
  int unsigned     left;

  function new(virtual tb_hs_if vif, tb_hs_sb sb);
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
    p_ready = (r == 0) ? 100 : (r == 1) ? 60 : (r == 2) ? 20 : 3;
    left    = urand_range(8, 80);
  endfunction

  task drive();
    forever begin
      @(posedge vif.dst_clk);
      if (left == 0) pick_profile();
      else left--;
      if (!vif.dst_rst_n || !enable) vif.dst_ready <= 1'b0;
      else vif.dst_ready <= drain || (($urandom % 100) < p_ready);
    end
  endtask

  task monitor();
    bit          pending = 1'b0;  // presented and not taken at the previous edge
    logic [31:0] pending_data;
    forever begin
      @(posedge vif.dst_clk);
      if (sample && vif.src_rst_n && vif.dst_rst_n) begin
        if ($isunknown(vif.dst_valid)) begin
          check_fail($sformatf("%s: dst_valid unknown", sb.name));
        end else begin
          if (pending && !vif.dst_valid)
            check_fail($sformatf("%s: dst_valid fell before dst_ready", sb.name));
          if (pending && vif.dst_valid && vif.dst_data !== pending_data)
            check_fail($sformatf(
                       "%s: dst_data changed from %0h to %0h while dst_valid high",
                       sb.name,
                       pending_data,
                       vif.dst_data
                       ));
          if (vif.dst_valid) begin
            if ($isunknown(vif.dst_data))
              check_fail($sformatf("%s: dst_data unknown with dst_valid", sb.name));
            sb.dst_sample(vif.dst_data, vif.dst_ready);
          end
          pending      = vif.dst_valid && !vif.dst_ready;
          pending_data = vif.dst_data;
        end
      end else begin
        pending = 1'b0;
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
