// Thermal sensor model (specification: integration, thermal sensor): on a request, the sample is
// put on the data pins and the acknowledge rises a random delay (ack_min to ack_max aon_clk
// cycles) later; the data stay stable while the acknowledge is high; the acknowledge falls the
// cycle after the request falls. never_ack (or the next fail_next requests) never answers. The
// temperature follows a ramp (temp moves by step per sample towards target), a list of values
// (trace, one per sample, taken first) or stays constant; noise adds a uniform offset in
// [-noise, +noise]. Every delivered sample is recorded in delivered (for the reference model).
class arp_ts_model;
  string name;
  int unsigned ack_min;
  int unsigned ack_max;
  bit never_ack;
  int unsigned fail_next;
  logic ack;
  logic [9:0] data;
  int temp;  // temperature code before noise
  int target;
  int unsigned step;  // ramp step per sample (0: constant)
  int unsigned noise;
  int trace[$];  // values for the next samples, used first
  int delivered[$];
  int unsigned cnt;
  int unsigned wait_n;
  logic req_q;
  int unsigned n_req;
  // Kept for compatibility with the plain model: conversion time and a constant temperature
  int unsigned conv_time;

  function new(string name);
    this.name = name;
    ack_min   = 8;
    ack_max   = 8;
    conv_time = 8;
    never_ack = 1'b0;
    fail_next = 0;
    temp      = 300;
    target    = 300;
    step      = 0;
    noise     = 0;
    reset();
  endfunction

  function void reset();
    ack    = 1'b0;
    data   = 10'(temp);
    cnt    = 0;
    wait_n = 0;
    req_q  = 1'b0;
    n_req  = 0;
    trace.delete();
    delivered.delete();
  endfunction

  function void set_temp(int t);
    temp   = t;
    target = t;
    step   = 0;
  endfunction

  function void ramp(int to, int unsigned step_per_sample);
    target = to;
    step   = step_per_sample;
  endfunction

  function int next_sample();
    int v;
    if (trace.size() > 0) v = trace.pop_front();
    else begin
      v = temp;
      if (step != 0) begin
        if (temp < target) temp = (temp + int'(step) > target) ? target : temp + int'(step);
        else if (temp > target) temp = (temp - int'(step) < target) ? target : temp - int'(step);
      end
    end
    if (noise != 0) v += $urandom_range(2 * noise, 0) - int'(noise);
    if (v < 0) v = 0;
    if (v > 1023) v = 1023;
    return v;
  endfunction

  function void tick(logic req);
    if (req === 1'b1 && req_q !== 1'b1) begin
      n_req++;
      cnt = 0;
      if (never_ack) wait_n = 0;
      else if (fail_next > 0) begin
        fail_next--;
        wait_n = 0;
      end else wait_n = $urandom_range(ack_max, ack_min) + 1;
    end
    req_q = req;
    if (req === 1'b1 && !ack) begin
      cnt++;
      if (wait_n != 0 && cnt >= wait_n) begin
        int v;
        v    = next_sample();
        data = 10'(v);
        delivered.push_back(v);
        ack = 1'b1;
      end
    end else if (req !== 1'b1 && ack) begin
      ack = 1'b0;
    end
  endfunction

  // A late answer for a request that was never acknowledged (the sensor recovers)
  function void recover();
    never_ack = 1'b0;
    fail_next = 0;
    if (req_q === 1'b1 && !ack) begin
      cnt    = 0;
      wait_n = $urandom_range(ack_max, ack_min) + 1;
    end
  endfunction
endclass
