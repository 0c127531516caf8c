// Aon-side driver of one clock generator, acting as the clock controller would: the
// cfg_valid/cfg_ready change handshake, gate_arm, and the forced release (force_rel rises once
// sw_busy has been high for force_timeout aon_clk cycles and stays high until sw_busy falls).
// Checks: cfg_ready is low at the edge after an acceptance and returns within max_cfg_cycles;
// sw_busy is low from 8 aon_clk cycles after a change completed until the next one.
class tb_cg_aon;
  string           name;
  virtual tb_cg_if vif;
  tb_cg_mon        mon;
  int unsigned     force_timeout;
  int unsigned     max_cfg_cycles;
  bit              in_change;
  bit              force_allowed;  // a source is stopped: a forced release is expected
  int unsigned     n_force;
  bit              busy_seen;
  tb_clk_src       stop_src;  // when set: stopped stop_delay ps after the next acceptance
  longint          stop_delay;
  int unsigned     last_cycles;  // aon_clk cycles from the last acceptance to cfg_ready
  int unsigned     n_idle_busy;  // cycles of sw_busy high with no change in flight
  int unsigned     idle_busy_print;  // of those, reported in full (the rest are counted)

  function new(string name, virtual tb_cg_if vif, tb_cg_mon mon);
    this.name       = name;
    this.vif        = vif;
    this.mon        = mon;
    force_timeout   = 200;
    max_cfg_cycles  = 9000;  // above the specification's bound for the bench's timeout (8,256)
    in_change       = 1'b0;
    force_allowed   = 1'b0;
    n_force         = 0;
    busy_seen       = 1'b0;
    stop_src        = null;
    stop_delay      = 0;
    last_cycles     = 0;
    n_idle_busy     = 0;
    idle_busy_print = 1000000;
  endfunction

  task force_ctrl();
    int unsigned cnt = 0;
    int unsigned idle = 0;
    forever begin
      @(posedge vif.aon_clk);
      idle = in_change ? 0 : idle + 1;
      if (!vif.aon_rst_n) begin
        cnt = 0;
        vif.ctl.force_rel <= 1'b0;
      end else if (vif.sts.sw_busy === 1'b1) begin
        busy_seen = 1'b1;
        if (idle > 8) begin
          n_idle_busy++;
          if (n_idle_busy <= idle_busy_print)
            check_fail($sformatf("%s: sw_busy high with no change in flight", name));
          else err_count++;
        end
        if (cnt == force_timeout && !vif.ctl.force_rel) begin
          if (!force_allowed)
            check_fail($sformatf(
                       {
                         "%s: source switch with both sources running ",
                         "still busy after %0d aon_clk cycles"
                       },
                       name,
                       force_timeout
                       ));
          vif.ctl.force_rel <= 1'b1;
          n_force++;
        end
        if (cnt <= force_timeout) cnt++;
      end else begin
        if ($isunknown(vif.sts.sw_busy)) check_fail($sformatf("%s: sw_busy unknown", name));
        cnt = 0;
        vif.ctl.force_rel <= 1'b0;
      end
    end
  endtask

  // Requests a change to (s, div_m1) and waits until it is complete (cfg_ready returned).
  task configure(int s, int unsigned div_m1);
    int unsigned cycles = 0;
    @(posedge vif.aon_clk);
    vif.ctl.cfg_valid <= 1'b1;
    vif.ctl.src       <= 4'(s);
    vif.ctl.div_m1    <= 4'(div_m1);
    do begin
      @(posedge vif.aon_clk);
      if (++cycles > max_cfg_cycles) $fatal(1, "%s: cfg_ready never high", name);
    end while (vif.sts.cfg_ready !== 1'b1);
    // accepted at this edge
    vif.ctl.cfg_valid <= 1'b0;
    in_change = 1'b1;
    busy_seen = 1'b0;
    mon.begin_change(s, div_m1 + 1);
    if (mon.trace)
      $display(
          "%s: [%0d ps] change to source %0d ratio %0d accepted", name, now_ps(), s, div_m1 + 1
      );
    @(posedge vif.aon_clk);
    if (vif.sts.cfg_ready !== 1'b0)
      check_fail($sformatf(
                 "%s: cfg_ready still high at the edge after the change was accepted", name));
    if (stop_src != null) begin
      fork
        begin
          tb_clk_src s_to_stop = stop_src;
          delay_ps(stop_delay);
          s_to_stop.stop_req = 1'b1;
        end
      join_none
    end
    cycles = 0;
    while (vif.sts.cfg_ready !== 1'b1) begin
      @(posedge vif.aon_clk);
      if (++cycles > max_cfg_cycles)
        $fatal(
            1,
            "%s",
            $sformatf(
                {
                  "%s: watchdog: change to source %0d ratio %0d not complete after %0d aon_clk ",
                  "cycles (sw_busy %s, force_rel %b, %0d clk_free_o rising edges)"
                },
                name,
                s,
                div_m1 + 1,
                cycles,
                busy_seen ? "seen high" : "never high",
                vif.ctl.force_rel,
                mon.n_free_rise
            )
        );
    end
    last_cycles        = cycles + 1;
    mon.pending_steady = 1'b1;
    in_change          = 1'b0;
  endtask

  function void start();
    fork
      force_ctrl();
    join_none
  endfunction

endclass
