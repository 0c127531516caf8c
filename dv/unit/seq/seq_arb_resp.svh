// Inrush arbiter responder for one requester, honouring and checking the requester's side of
// the protocol: req is a level until the grant pulse and falls in the cycle after it; each weight
// is held until a rel pulse releases it (oldest first); at most two grants held, a request while
// two are held only in a cycle that releases one; ram stable while req is high; rel only while
// holding. The grant comes after a random latency (at least the arbiter's one cycle).
class seq_arb_resp;
  virtual seq_if vif;
  seq_ctx        ctx;
  int unsigned   held         = 0;  // grants held
  int            lat          = -1;
  bit            gnt_q        = 0;  // grant driven for the current cycle
  bit            p_req        = 0;
  bit            p_ram        = 0;
  int unsigned   n_gnt        = 0;
  int unsigned   n_rel        = 0;
  int unsigned   n_second     = 0;  // grants given while another was held
  int unsigned   n_reset_held = 0;
  bit            gnt_prev     = 0;  // grant driven in the previous cycle

  function new(virtual seq_if vif, seq_ctx ctx);
    this.vif = vif;
    this.ctx = ctx;
  endfunction

  task run();
    forever begin
      bit req, ram, rel, g;
      @(vif.cb);
      if (!vif.cb.rst_n) begin
        // a weight held across a reset is dropped by the reset, not released
        n_reset_held += held;
        held  = 0;
        lat   = -1;
        gnt_q = 0;
        p_req = 0;
        vif.cb.arb_gnt <= 0;
        continue;
      end
      req = vif.cb.arb_req.req;
      ram = vif.cb.arb_req.ram;
      rel = vif.cb.arb_req.rel;
      g   = vif.cb.arb_gnt;
      if (g) begin
        if (held != 0) n_second++;
        held++;
        n_gnt++;
      end else if (p_req && !req && !gnt_prev && !ctx.relaxed) begin
        seq_util::fail("arbiter request withdrawn before its grant");
      end
      if (gnt_prev && req && !rel)
        seq_util::fail("arbiter req still high in the cycle after the grant");
      if (req && p_req && ram != p_ram && !gnt_prev) seq_util::fail("ram changed while req high");
      if (rel) begin
        if (held == 0) seq_util::fail("rel without a grant held");
        else held--;
        n_rel++;
      end
      if (req && held >= 2 && !g) seq_util::fail("third request while two grants are held");
      // grant
      gnt_prev = g;
      if (req && !g && held < 2) begin
        if (lat < 0) lat = seq_util::urange(ctx.gnt_min, ctx.gnt_max);
        if (lat == 0) begin
          vif.cb.arb_gnt <= 1;
          lat = -1;
        end else begin
          lat--;
          vif.cb.arb_gnt <= 0;
        end
      end else begin
        if (!req) lat = -1;
        vif.cb.arb_gnt <= 0;
      end
      p_req = req;
      p_ram = ram;
    end
  endtask

endclass
