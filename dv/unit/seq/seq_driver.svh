// Policy-side driver of the sequencer: four-phase requests (req with the target mode until the
// acknowledge, then req low until the acknowledge falls) and fault-clear pulses.
class seq_driver;
  virtual seq_if vif;
  int unsigned   ack_wait_max = 20000;

  function new(virtual seq_if vif);
    this.vif = vif;
  endfunction

  task idle();
    arp_pkg::arp_seq_req_t r;
    r        = '0;
    r.req    = 0;
    r.mode   = arp_pkg::MODE_OFF;
    r.cancel = 0;
    vif.cb.req       <= r;
    vif.cb.fault_clr <= 0;
  endtask

  // Drives one request; returns the result and mode seen with the acknowledge.
  task request(int to, output int result, output int mode);
    arp_pkg::arp_seq_req_t r;
    int unsigned           n = 0;
    r        = '0;
    r.req    = 1;
    r.mode   = arp_pkg::arp_mode_e'(to);
    r.cancel = 0;
    vif.cb.req <= r;
    do begin
      @(vif.cb);
      n++;
      if (n > ack_wait_max) $fatal(1, "no acknowledge %0d cycles after a request", n);
    end while (!vif.cb.rsp.ack);
    result = vif.cb.rsp.result;
    mode   = vif.cb.rsp.mode;
    r.req  = 0;
    vif.cb.req <= r;
    n = 0;
    // four-phase: the acknowledge stays high until req falls, then falls
    @(vif.cb);
    if (!vif.cb.rsp.ack) seq_util::fail("acknowledge fell before the request");
    do begin
      @(vif.cb);
      n++;
      if (n > 8) begin
        seq_util::fail("acknowledge did not fall after the request fell");
        break;
      end
    end while (vif.cb.rsp.ack);
  endtask

  task fault_clear();
    vif.cb.fault_clr <= 1;
    @(vif.cb);
    vif.cb.fault_clr <= 0;
  endtask
endclass
