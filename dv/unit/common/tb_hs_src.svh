// Source side of the handshake crossing bench: src_valid with random gaps (profiles from
// back-to-back to sparse), data held stable until accepted; checks that src_ready is low at the
// edge after an acceptance (held low until the acknowledge returns, which takes at least a
// synchronizer's latency) and records every acceptance in the scoreboard.
class tb_hs_src;
  virtual tb_hs_if        vif;
  tb_hs_sb                sb;
  logic            [31:0] mask;
  bit                     enable;
  bit                     sample;
  longint                 n_target;
  longint                 n_sent;
  int unsigned            p_valid;
  int unsigned            left;

  function new(virtual tb_hs_if vif, tb_hs_sb sb, int unsigned width);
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
    p_valid = (r == 0) ? 100 : (r == 1) ? 60 : (r == 2) ? 20 : 3;
    left    = urand_range(8, 80);
  endfunction

  task drive();
    bit accepted;
    forever begin
      @(posedge vif.src_clk);
      accepted = vif.src_valid && vif.src_ready && vif.src_rst_n;
      if (accepted) n_sent++;
      if (left == 0) pick_profile();
      else left--;
      if (!vif.src_rst_n || !enable) begin
        vif.src_valid <= 1'b0;
      end else if (!vif.src_valid || accepted) begin
        if (n_sent < n_target && ($urandom % 100) < p_valid) begin
          vif.src_valid <= 1'b1;
          vif.src_data  <= $urandom & mask;
        end else begin
          vif.src_valid <= 1'b0;
        end
      end
    end
  endtask

  task monitor();
    bit accepted_q = 1'b0;
    forever begin
      @(posedge vif.src_clk);
      if (sample && vif.src_rst_n && vif.dst_rst_n) begin
        if ($isunknown(vif.src_ready)) begin
          check_fail($sformatf("%s: src_ready unknown", sb.name));
        end else begin
          if (accepted_q && vif.src_ready)
            check_fail($sformatf("%s: src_ready high at the edge after an acceptance", sb.name));
          accepted_q = vif.src_valid && vif.src_ready;
          if (accepted_q) sb.src_accept(vif.src_data);
        end
      end else begin
        accepted_q = 1'b0;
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
