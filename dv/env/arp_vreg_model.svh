// Voltage regulator model, one channel: four-phase request/acknowledge; the acknowledge rises a
// settle time after the request rises and falls after it falls. Idle until the DVFS controller is
// built (the request stays low).
class arp_vreg_model;
  string       name;
  int unsigned settle;  // aon_clk cycles
  logic        ack;
  int unsigned cnt;

  function new(string name);
    this.name = name;
    settle    = 10;
    reset();
  endfunction

  function void reset();
    ack = 1'b0;
    cnt = 0;
  endfunction

  function void tick(logic req);
    if (req === 1'b1 && !ack) begin
      if (cnt >= settle) begin
        ack = 1'b1;
        cnt = 0;
      end else begin
        cnt++;
      end
    end else if (req !== 1'b1 && ack) begin
      ack = 1'b0;
    end
  endfunction
endclass
