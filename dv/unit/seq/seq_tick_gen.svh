// Delay tick: a one-cycle pulse every (prescale + 1) cycles, as the register block makes it.
class seq_tick_gen;
  virtual seq_if vif;
  int unsigned   prescale = 0;
  int unsigned   cnt      = 0;

  function new(virtual seq_if vif);
    this.vif = vif;
  endfunction

  task run();
    forever begin
      @(vif.cb);
      if (cnt >= prescale) begin
        cnt = 0;
        vif.cb.dly_tick <= 1;
      end else begin
        cnt++;
        vif.cb.dly_tick <= 0;
      end
    end
  endtask
endclass
