// One possible state of a power domain in the reference model: settled mode, the requests not
// yet completed (oldest first, by command number), the software target register, the last result
// and the domain's event bits. The model keeps every state the specification allows after what it
// has observed; two states differ only where the pins cannot tell them apart (for example whether
// a request reached the queue before or after a transition started).
class arp_dom_hyp;
  // Results (PD_STATUS last result encoding)
  localparam int R_NONE = 0;
  localparam int R_DONE = 1;
  localparam int R_DENIED = 2;
  localparam int R_FAULT = 3;
  localparam int R_ABORTED = 4;

  int mode;  // settled mode; -1 in FAULT
  int q                                   [$];  // requested modes, oldest first
  int qn                                  [$];  // command number of each request
  int sw_tgt;  // software target register
  int last_result;
  bit fault;
  int fault_step;
  int fault_code;
  // Per-domain event bits (PD_DONE, PD_DENY, PD_FAULT) and this domain's share of IRQ_RAW bits
  // 0 to 2 since their last clear
  bit ev_done;
  bit ev_deny;
  bit ev_fault;
  bit irq_done;
  bit irq_deny;
  bit irq_fault;
  // PD_STATUS abort stage of the last ABORTED result (0 none)
  int abort_stage;

  function new();
    mode        = 0;
    sw_tgt      = 0;
    last_result = 0;
    fault       = 1'b0;
    fault_step  = 0;
    fault_code  = 0;
    abort_stage = 0;
    ev_done     = 1'b0;
    ev_deny     = 1'b0;
    ev_fault    = 1'b0;
    irq_done    = 1'b0;
    irq_deny    = 1'b0;
    irq_fault   = 1'b0;
  endfunction

  function arp_dom_hyp copy();
    arp_dom_hyp h;
    h             = new();
    h.mode        = mode;
    h.q           = q;
    h.qn          = qn;
    h.sw_tgt      = sw_tgt;
    h.last_result = last_result;
    h.fault       = fault;
    h.fault_step  = fault_step;
    h.fault_code  = fault_code;
    h.abort_stage = abort_stage;
    h.ev_done     = ev_done;
    h.ev_deny     = ev_deny;
    h.ev_fault    = ev_fault;
    h.irq_done    = irq_done;
    h.irq_deny    = irq_deny;
    h.irq_fault   = irq_fault;
    return h;
  endfunction

  function bit same(arp_dom_hyp o);
    return mode == o.mode && qn == o.qn && sw_tgt == o.sw_tgt && last_result == o.last_result &&
        fault == o.fault && fault_step == o.fault_step && fault_code == o.fault_code &&
        abort_stage == o.abort_stage &&
        ev_done == o.ev_done && ev_deny == o.ev_deny && ev_fault == o.ev_fault &&
        irq_done == o.irq_done && irq_deny == o.irq_deny && irq_fault == o.irq_fault;
  endfunction

  // Result of a completed request or transition: last result and event bits.
  function void result_event(int result);
    last_result = result;
    case (result)
      R_DONE: begin
        ev_done  = 1'b1;
        irq_done = 1'b1;
      end
      R_DENIED: begin
        ev_deny  = 1'b1;
        irq_deny = 1'b1;
      end
      R_FAULT: begin
        ev_fault  = 1'b1;
        irq_fault = 1'b1;
      end
      // ABORTED sets no per-domain event bit and no interrupt of the domain (the cluster unit
      // counts it)
      default: ;
    endcase
  endfunction

  // The head request completes with result.
  function void complete(int result);
    void'(q.pop_front());
    void'(qn.pop_front());
    result_event(result);
  endfunction

  // Own target: the head request, else the software target register.
  function int own_target();
    return (q.size() > 0) ? q[0] : sw_tgt;
  endfunction

  function string sprint();
    string s;
    s = $sformatf("mode %0d sw_tgt %0d last %0d fault %0b queue {", mode, sw_tgt, last_result,
                  fault);
    foreach (q[i]) s = {s, $sformatf(" %0d#%0d", q[i], qn[i])};
    return {s, " }"};
  endfunction
endclass
