// Busy-input model of one DVFS domain (specification: integration, busy inputs): NUM_BUSY
// asynchronous levels on the model's own clock. Input b is high for duty[b] percent of each
// pwm-cycle period of that clock (0: always low, 100: always high), so a window of the governor
// sees about duty[b] percent of its cycles busy; a test changes the duty per window with
// set_duty / set_all / set_half. The reference model counts the levels at the pins, not these
// knobs.
class arp_busy_model;
  string               name;
  virtual arp_avs_intf vif;
  int unsigned         k;
  int unsigned         period_ps;
  int unsigned         pwm;  // model cycles per busy period
  int unsigned         duty                                 [NUM_BUSY];  // percent

  function new(string name, int unsigned k);
    this.name = name;
    this.k    = k;
    period_ps = 7300 + 310 * k;
    pwm       = 20;
    vif       = null;
    foreach (duty[b]) duty[b] = 0;
  endfunction

  function void set_duty(int unsigned b, int unsigned pct);
    duty[b] = pct > 100 ? 100 : pct;
  endfunction

  function void set_all(int unsigned pct);
    foreach (duty[b]) set_duty(b, pct);
  endfunction

  // Half of the inputs always busy, the others never (utilization exactly 128)
  function void set_half();
    foreach (duty[b]) set_duty(b, (b < NUM_BUSY / 2) ? 100 : 0);
  endfunction

  task run();
    int unsigned ph;
    vif.busy[k] = '0;
    #((1100 + 530 * k) * 1ps);
    ph = 0;
    forever begin
      for (int b = 0; b < NUM_BUSY; b++) begin
        // Inputs are staggered by a quarter period so that they do not switch together
        int unsigned p;
        p              = (ph + b * pwm / 4) % pwm;
        vif.busy[k][b] = (p * 100 < duty[b] * pwm);
      end
      ph = (ph + 1) % pwm;
      #(period_ps * 1ps);
    end
  endtask
endclass
