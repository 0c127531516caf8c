// Test of one arp_hs_cdc instance: four phases, each with new random source and destination
// clock periods (ratios 1:7 to 7:1) and phases, random valid gaps and dst_ready stalls. Phase 1
// resets both sides in the middle of its traffic. After every reset dst_valid is low and
// dst_data equals RESET_VAL until the first transfer. A progress watchdog fails the test when no
// transfer completes for 400 slow-clock periods.
class tb_hs_test;
  string                  name;
  virtual tb_hs_if        vif;
  int unsigned            width;
  logic            [31:0] reset_val;
  int unsigned            n_items;
  tb_clk_src              ssrc;
  tb_clk_src              dsrc;
  tb_hs_sb                sb;
  tb_hs_src               src;
  tb_hs_dst               dst;
  longint                 sper;
  longint                 dper;

  function new(string name, virtual tb_hs_if vif, virtual tb_src_clk_if cvif, int unsigned width,
               logic [31:0] reset_val, int unsigned n_items);
    this.name      = name;
    this.vif       = vif;
    this.width     = width;
    this.reset_val = reset_val;
    this.n_items   = n_items;
    ssrc           = new(cvif, 0, 2500, 2500, 0);
    dsrc           = new(cvif, 1, 2500, 2500, 0);
    sb             = new(name);
    src            = new(vif, sb, width);
    dst            = new(vif, sb);
    sper           = 5000;
    dper           = 5000;
  endfunction

  function void pick_clocks();
    int unsigned base = urand_range(1600, 3200);
    int unsigned n = urand_range(1, 7);
    int unsigned d = urand_range(1, 7);
    if ($urandom % 3 == 0) begin
      n = ($urandom % 2) ? 1 : 7;
      d = 8 - n;
    end
    sper = 2 * ((base * n + urand_range(0, 97)) / 2);
    dper = 2 * ((base * d + urand_range(0, 97)) / 2);
  endfunction

  function void set_clock(tb_clk_src s, longint per);
    s.hi_ps = per / 2;
    s.lo_ps = per - per / 2;
  endfunction

  task check_reset_value(string when);
    if (vif.dst_valid !== 1'b0)
      check_fail($sformatf("%s: dst_valid %b %s", name, vif.dst_valid, when));
    if (vif.dst_data !== reset_val)
      check_fail($sformatf("%s: dst_data %0h %s, RESET_VAL %0h", name, vif.dst_data, when, reset_val
                 ));
  endtask

  task reset_both();
    longint slow;
    src.enable = 1'b0;
    dst.enable = 1'b0;
    delay_ps(urand_range(0, 3000));
    src.sample    = 1'b0;
    dst.sample    = 1'b0;
    vif.src_rst_n = 1'b0;
    vif.dst_rst_n = 1'b0;
    sb.flush();
    slow = (ssrc.period_ps() > dsrc.period_ps()) ? ssrc.period_ps() : dsrc.period_ps();
    set_clock(ssrc, sper);
    set_clock(dsrc, dper);
    if (sper > slow) slow = sper;
    if (dper > slow) slow = dper;
    delay_ps(4 * slow);
    check_reset_value("in reset");
    fork
      begin
        repeat (urand_range(1, 3)) @(negedge vif.src_clk);
        vif.src_rst_n = 1'b1;
      end
      begin
        repeat (urand_range(1, 3)) @(negedge vif.dst_clk);
        vif.dst_rst_n = 1'b1;
      end
    join
    src.sample = 1'b1;
    dst.sample = 1'b1;
    repeat (3) @(posedge vif.dst_clk);
    check_reset_value("after reset");
    src.n_sent   = 0;
    src.n_target = n_items;
    sb.n_src     = 0;
    sb.n_dst     = 0;
    src.enable   = 1'b1;
    dst.drain    = 1'b0;
    dst.enable   = 1'b1;
  endtask

  task progress_watchdog();
    longint last = -1;
    longint slow;
    forever begin
      slow = (sper > dper) ? sper : dper;
      delay_ps(400 * slow);
      if (src.enable && (src.n_sent < src.n_target || sb.q.size() != 0) &&
          sb.n_src + sb.n_dst == last)
        $fatal(
            1,
            "%s: watchdog: no transfer for 400 periods (%0d of %0d sent, %0d outstanding)",
            name,
            src.n_sent,
            src.n_target,
            sb.q.size()
        );
      last = sb.n_src + sb.n_dst;
    end
  endtask

  task run();
    longint total = 0;
    delay_ps(1000);  // reset was high since time 0: this assertion is an edge
    vif.src_rst_n = 1'b0;
    vif.dst_rst_n = 1'b0;
    vif.src_valid = 1'b0;
    vif.src_data  = '0;
    vif.dst_ready = 1'b0;
    ssrc.phase_ps = urand_range(0, 5000);
    dsrc.phase_ps = urand_range(0, 5000);
    ssrc.start();
    dsrc.start();
    src.start();
    dst.start();
    fork
      progress_watchdog();
    join_none
    for (int phase = 0; phase < 4; phase++) begin
      pick_clocks();
      $display("%s phase %0d: source period %0d ps, destination period %0d ps", name, phase, sper,
               dper);
      reset_both();
      if (phase == 1) begin
        wait (sb.n_src >= n_items / 3);
        delay_ps(urand_range(0, 20000));
        $display("%s: reset with %0d outstanding after %0d transfers", name, sb.q.size(), sb.n_src);
      end else begin
        wait (src.n_sent == src.n_target);
        dst.drain = 1'b1;
        wait (sb.q.size() == 0);
        repeat (4) @(posedge vif.dst_clk);
        if (sb.n_src != n_items || sb.n_dst != n_items)
          check_fail($sformatf(
                     "%s phase %0d: %0d sent, %0d delivered, %0d issued",
                     name,
                     phase,
                     sb.n_src,
                     sb.n_dst,
                     n_items
                     ));
      end
      total += sb.n_dst;
    end
    $display("%s: %0d transfers delivered", name, total);
  endtask

endclass
