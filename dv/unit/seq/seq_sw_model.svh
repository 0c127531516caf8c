// Power switch segment models of both chains: each acknowledge follows its enable after a
// random charge or discharge time (four-phase, the integration section's switch interface),
// or never when withheld. Checks the enable side: an enable changes only when its acknowledge
// equals it (outside FAULT handling).
class seq_sw_model;
  virtual seq_if       vif;
  seq_ctx              ctx;
  int unsigned         n_seg[2];
  int                  cnt  [2] [4];  // cycles to the acknowledge change, -1 none pending
  bit            [3:0] ack  [2];
  bit            [3:0] p_en [2];

  function new(virtual seq_if vif, seq_ctx ctx, int unsigned n_lgc, int unsigned n_ram);
    this.vif = vif;
    this.ctx = ctx;
    n_seg[0] = n_lgc;
    n_seg[1] = n_ram;
    reset_state();
  endfunction

  function void reset_state();
    for (int c = 0; c < 2; c++) begin
      ack[c]  = 0;
      p_en[c] = 0;
      for (int i = 0; i < 4; i++) cnt[c][i] = -1;
    end
  endfunction

  task run();
    forever begin
      bit [3:0] en[2];
      @(vif.cb);
      if (!vif.cb.rst_n) begin
        reset_state();
        vif.cb.lgc_seg_ack <= 0;
        vif.cb.ram_seg_ack <= 0;
        continue;
      end
      en[0] = vif.cb.lgc_seg_en;
      en[1] = vif.cb.ram_seg_en;
      for (int c = 0; c < 2; c++) begin
        for (int i = 0; i < n_seg[c]; i++) begin
          if (en[c][i] != p_en[c][i] && p_en[c][i] != ack[c][i] && !ctx.relaxed)
            seq_util::fail(
                $sformatf(
                "%s segment %0d enable changed before its acknowledge", c ? "RAM" : "logic", i));
          if (en[c][i] != ack[c][i]) begin
            bit hold = en[c][i] ? ctx.sw_withhold_on[c][i] : ctx.sw_withhold_off[c];
            if (cnt[c][i] < 0 && !hold) cnt[c][i] = seq_util::urange(ctx.sw_min, ctx.sw_max);
            if (hold) cnt[c][i] = -1;
          end else begin
            cnt[c][i] = -1;
          end
          if (cnt[c][i] == 0) begin
            ack[c][i] = en[c][i];
            cnt[c][i] = -1;
          end else if (cnt[c][i] > 0) begin
            cnt[c][i]--;
          end
        end
      end
      p_en = en;
      vif.cb.lgc_seg_ack <= ack[0];
      vif.cb.ram_seg_ack <= ack[1];
    end
  endtask
endclass
