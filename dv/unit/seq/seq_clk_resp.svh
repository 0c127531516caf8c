// Clock controller responder for the domain (state match): the reported state moves to the
// requested one after a random latency; a RUN -> STOP request can be denied (denied high, state
// stays RUN, denied falls when the request returns to RUN); a state can be withheld for
// timeout tests. Checks the sequencer's side: a new state is requested only once the previous
// one was reached or denied (outside FAULT handling), and only along STOP -> OPEN -> RUN ->
// STOP (RUN again after a deny).
class seq_clk_resp;
  virtual seq_if vif;
  seq_ctx        ctx;
  int unsigned   cur;
  bit            denied;
  int            lat     = -1;
  int unsigned   p_req;
  int unsigned   n_deny  = 0;

  function new(virtual seq_if vif, seq_ctx ctx);
    this.vif = vif;
    this.ctx = ctx;
  endfunction

  function void reset_state();
    cur    = arp_pkg::CLKD_STOP;
    denied = 0;
    lat    = -1;
    p_req  = arp_pkg::CLKD_STOP;
  endfunction

  task run();
    reset_state();
    forever begin
      int unsigned               r;
      arp_pkg::arp_clk_dom_rsp_t rsp;
      @(vif.cb);
      if (!vif.cb.rst_n) begin
        reset_state();
      end else begin
        r = vif.cb.clk_req.state;
        if (r != p_req && !ctx.relaxed) begin
          bit ok_seq = (p_req == arp_pkg::CLKD_STOP && r == arp_pkg::CLKD_OPEN) ||
                       (p_req == arp_pkg::CLKD_OPEN && r == arp_pkg::CLKD_RUN) ||
                       (p_req == arp_pkg::CLKD_RUN && r == arp_pkg::CLKD_STOP) ||
                       (p_req == arp_pkg::CLKD_STOP && r == arp_pkg::CLKD_RUN && denied);
          if (!ok_seq) seq_util::fail($sformatf("clock request %0d -> %0d", p_req, r));
          if (cur != p_req && !denied)
            seq_util::fail($sformatf(
                           "clock request changed to %0d before state %0d was reached", r, p_req));
        end
        if (r != p_req) lat = -1;
        if (denied) begin
          // denied falls (and RUN matches) once the request is back at RUN
          if (r == arp_pkg::CLKD_RUN) begin
            if (lat < 0) lat = seq_util::urange(ctx.clk_min, ctx.clk_max);
            if (lat == 0) denied = 0;
            else lat--;
          end
        end else if (r != cur) begin
          if (lat < 0) lat = seq_util::urange(ctx.clk_min, ctx.clk_max);
          if (lat == 0) begin
            lat = -1;
            if (cur == arp_pkg::CLKD_RUN && r == arp_pkg::CLKD_STOP && ctx.clk_deny_next) begin
              denied            = 1;
              ctx.clk_deny_next = 0;
              n_deny++;
            end else if (int'(r) != ctx.clk_withhold) begin
              cur = r;
            end
          end else begin
            lat--;
          end
        end
        p_req = r;
      end
      rsp.state  = arp_pkg::arp_clk_dom_e'(cur);
      rsp.denied = denied;
      rsp.idle   = (cur == arp_pkg::CLKD_RUN) && ($urandom % 8 == 0);
      vif.cb.clk_rsp <= rsp;
    end
  endtask
endclass
