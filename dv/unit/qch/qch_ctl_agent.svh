// Controller-side agent of one combiner port: a Q-Channel controller (as a device channel
// controller's bridge slot behaves) with random request times and hold times. It checks the
// port's device-side protocol (the combiner answering as a device): QACCEPTn and QDENY change
// only in answer to a QREQn change, never both asserted, and every answer within resp_max.
// An absent port (not in PORT_MASK) toggles QREQn at random and checks that its outputs never
// change.
class qch_ctl_agent;
  typedef enum {
    C_RUN,    // QREQn high, QACCEPTn high
    C_ENTRY,  // QREQn low, waiting for QACCEPTn low or QDENY high
    C_HELD,   // QREQn low, QACCEPTn low
    C_EXIT,   // QREQn high, waiting for QACCEPTn high
    C_DENY    // QREQn high after a deny, waiting for QDENY low
  } st_e;

  virtual qch_if vif;
  int unsigned   port;
  bit            present;
  st_e           st;
  int unsigned   cnt;
  int unsigned   wait_n;
  // knobs
  int unsigned   req_pct      = 5;  // chance per cycle in RUN of an entry request
  int unsigned   hold_min     = 1;
  int unsigned   hold_max     = 40;
  int unsigned   resp_max     = 200;
  bit            run_en       = 1;
  // results
  int unsigned   n_acc        = 0;
  int unsigned   n_deny       = 0;
  int unsigned   n_exit       = 0;
  bit            last_denied;
  longint        req_cycle;
  bit            abs_init;
  bit            abs_acc;
  bit            abs_deny;
  bit            abs_act;

  function new(virtual qch_if vif, int unsigned port, bit present);
    this.vif     = vif;
    this.port    = port;
    this.present = present;
    st           = C_HELD;
    cnt          = 0;
  endfunction

  function void reset_state();
    st       = C_HELD;
    cnt      = qch_util::urange(hold_min, hold_max);
    abs_init = 0;
  endfunction

  // One cycle: looks at the sample of this cycle, drives QREQn for the next one.
  function void step(ref logic [31:0] qreqn_next);
    bit acc = vif.cb.ctl_qacceptn[port];
    bit deny = vif.cb.ctl_qdeny[port];
    if (!present) begin
      if (!abs_init) begin
        abs_init = 1;
        abs_acc  = acc;
        abs_deny = deny;
        abs_act  = vif.cb.ctl_qactive[port];
      end else if (acc !== abs_acc || deny !== abs_deny ||
                   vif.cb.ctl_qactive[port] !== abs_act) begin
        qch_util::fail($sformatf("absent port %0d: outputs changed", port));
        abs_acc  = acc;
        abs_deny = deny;
        abs_act  = vif.cb.ctl_qactive[port];
      end
      if (qch_util::urange(0, 99) < 10) qreqn_next[port] = ~qreqn_next[port];
      return;
    end
    if (!acc && deny) qch_util::fail($sformatf("port %0d: QDENY high with QACCEPTn low", port));
    unique case (st)
      C_RUN: begin
        if (!acc || deny)
          qch_util::fail($sformatf("port %0d: answer changed with no request", port));
        if (run_en && qch_util::urange(0, 99) < req_pct) begin
          qreqn_next[port] = 1'b0;
          st               = C_ENTRY;
          wait_n           = 0;
          req_cycle        = qch_util::cycle + 1;
        end
      end
      C_ENTRY: begin
        wait_n++;
        if (!acc) begin
          n_acc++;
          last_denied = 0;
          st          = C_HELD;
          cnt         = qch_util::urange(hold_min, hold_max);
        end else if (deny) begin
          n_deny++;
          last_denied      = 1;
          qreqn_next[port] = 1'b1;
          st               = C_DENY;
          wait_n           = 0;
        end else if (wait_n > resp_max) begin
          qch_util::fail($sformatf("port %0d: no answer to entry within %0d cycles", port, resp_max
                         ));
          wait_n = 0;
        end
      end
      C_HELD: begin
        if (acc || deny) qch_util::fail($sformatf("port %0d: answer changed while held", port));
        if (cnt > 0) cnt--;
        if (cnt == 0 && (run_en || qch_util::urange(0, 3) == 0)) begin
          qreqn_next[port] = 1'b1;
          st               = C_EXIT;
          wait_n           = 0;
        end
      end
      C_EXIT: begin
        wait_n++;
        if (deny) qch_util::fail($sformatf("port %0d: QDENY on exit", port));
        if (acc) begin
          n_exit++;
          st = C_RUN;
        end else if (wait_n > resp_max) begin
          qch_util::fail($sformatf("port %0d: no answer to exit within %0d cycles", port, resp_max
                         ));
          wait_n = 0;
        end
      end
      C_DENY: begin
        wait_n++;
        if (!acc) qch_util::fail($sformatf("port %0d: QACCEPTn low during deny", port));
        if (!deny) begin
          st = C_RUN;
        end else if (wait_n > resp_max) begin
          qch_util::fail($sformatf("port %0d: QDENY not released within %0d cycles", port, resp_max
                         ));
          wait_n = 0;
        end
      end
      default: ;
    endcase
  endfunction
endclass
