// PLL model behind the PLL interface: lock rises a lock time after the enable rises (with the
// setting held) and falls when the enable falls. The output clock itself is a free-running
// test-bench clock. Until the PLL manager is built the enable stays low, so lock stays low.
class arp_pll_model;
  string       name;
  int unsigned lock_time;  // aon_clk cycles
  logic        lock;
  int unsigned cnt;

  function new(string name);
    this.name = name;
    lock_time = 20;
    reset();
  endfunction

  function void reset();
    lock = 1'b0;
    cnt  = 0;
  endfunction

  function void tick(logic en);
    if (en !== 1'b1) begin
      lock = 1'b0;
      cnt  = 0;
    end else if (!lock) begin
      if (cnt >= lock_time) lock = 1'b1;
      else cnt++;
    end
  endfunction
endclass
