// One APB4 transfer: request fields (the world of the requester: PPROT[1] 0 secure, 1
// non-secure), the expected error response, and what was observed (read data, PSLVERR, wait
// states, the apb_clk cycle the transfer completed in).
class arp_apb_txn;
  bit                 write;
  logic        [15:0] addr;
  logic        [31:0] wdata;
  logic        [ 3:0] strb;
  bit                 nonsec;  // PPROT[1]: 0 secure, 1 non-secure
  logic        [ 2:0] pprot;  // driven PPROT (bits 0 and 2 random), set by the agent
  int unsigned        idle_before;  // idle apb_clk cycles before the setup phase
  // Expectation (from the model) and result
  bit                 exp_err;
  bit                 chk_err;  // compare PSLVERR with exp_err
  logic        [31:0] rdata;
  bit                 err;
  bit                 aborted;  // abandoned by an APB reset before PREADY
  int unsigned        waits;  // access-phase cycles with PREADY low
  longint             t_done;  // apb_clk cycle of completion
  realtime            t_done_rt;

  function new(bit write = 1'b0, logic [15:0] addr = '0, logic [31:0] wdata = '0,
               logic [3:0] strb = 4'hF);
    this.write  = write;
    this.addr   = addr;
    this.wdata  = wdata;
    this.strb   = strb;
    nonsec      = 1'b0;
    pprot       = 3'b000;
    idle_before = 0;
    exp_err     = 1'b0;
    chk_err     = 1'b1;
    rdata       = '0;
    err         = 1'b0;
    aborted     = 1'b0;
    waits       = 0;
    t_done      = 0;
    t_done_rt   = 0;
  endfunction

  function string sprint();
    return $sformatf(
        "%s %s addr=0x%04h data=0x%08h strb=%b err=%0b waits=%0d",
        write ? "WR" : "RD",
        nonsec ? "NS" : "S",
        addr,
        write ? wdata : rdata,
        strb,
        err,
        waits
    );
  endfunction
endclass
