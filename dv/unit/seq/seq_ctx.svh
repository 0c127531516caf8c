// State shared by the bench's components: protocol relaxations while the domain is in FAULT or
// being cleared (the sequencer drops every enable and request there without the usual
// handshakes), and the responders' knobs.
class seq_ctx;
  bit relaxed = 0;
  // responder latencies (cycles)
  int unsigned sw_min = 0;
  int unsigned sw_max = 8;
  int unsigned gnt_min = 0;
  int unsigned gnt_max = 6;
  int unsigned clk_min = 1;
  int unsigned clk_max = 8;
  int unsigned rst_min = 1;
  int unsigned rst_max = 8;
  // injections
  bit clk_deny_next = 0;  // deny the next RUN -> STOP request
  int clk_withhold = -1;  // never reach this clock state
  int rst_withhold = -1;  // never follow rst_req to this level
  bit [3:0] sw_withhold_on[2];  // segment acknowledges that never rise
  bit sw_withhold_off[2];  // a chain whose acknowledges never fall
  function void release_all();
    clk_deny_next      = 0;
    clk_withhold       = -1;
    rst_withhold       = -1;
    sw_withhold_on[0]  = 0;
    sw_withhold_on[1]  = 0;
    sw_withhold_off[0] = 0;
    sw_withhold_off[1] = 0;
  endfunction
endclass
