// Reset controller responder for the domain: rst_ack follows rst_req after a random latency
// (four-phase), or never for a withheld level. Checks that rst_req changes only after the
// previous level was acknowledged (outside FAULT handling).
class seq_rst_resp;
  virtual seq_if vif;
  seq_ctx        ctx;
  bit            ack;
  int            lat    = -1;
  bit            p_req;

  function new(virtual seq_if vif, seq_ctx ctx);
    this.vif = vif;
    this.ctx = ctx;
  endfunction

  task run();
    ack   = 1;
    p_req = 1;
    forever begin
      bit r;
      @(vif.cb);
      if (!vif.cb.rst_n) begin
        ack   = 1;
        p_req = 1;
        lat   = -1;
      end else begin
        r = vif.cb.rst_req;
        if (r != p_req && ack != p_req && !ctx.relaxed)
          seq_util::fail("rst_req changed before its acknowledge");
        if (r != p_req) lat = -1;
        if (r != ack && int'(r) != ctx.rst_withhold) begin
          if (lat < 0) lat = seq_util::urange(ctx.rst_min, ctx.rst_max);
          if (lat == 0) begin
            ack = r;
            lat = -1;
          end else begin
            lat--;
          end
        end
        p_req = r;
      end
      vif.cb.rst_ack <= ack;
    end
  endtask
endclass
