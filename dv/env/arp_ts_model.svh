// Thermal sensor model: on a request, holds a temperature code and then raises the acknowledge;
// the code stays stable while the acknowledge is high; the acknowledge falls after the request.
// Idle until the thermal manager is built (the request stays low).
class arp_ts_model;
  string             name;
  int unsigned       conv_time;  // aon_clk cycles
  logic              ack;
  logic        [9:0] data;
  logic        [9:0] temp;  // temperature the sensor reports
  int unsigned       cnt;

  function new(string name);
    this.name = name;
    conv_time = 8;
    temp      = 10'd300;
    reset();
  endfunction

  function void reset();
    ack  = 1'b0;
    data = temp;
    cnt  = 0;
  endfunction

  function void tick(logic req);
    if (req === 1'b1 && !ack) begin
      if (cnt >= conv_time) begin
        data = temp;
        ack  = 1'b1;
        cnt  = 0;
      end else begin
        cnt++;
      end
    end else if (req !== 1'b1 && ack) begin
      ack = 1'b0;
    end
  endfunction
endclass
