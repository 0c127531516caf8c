// Bridge-side agent: a Q-Channel device (the bridge) with random accept / deny and random
// response latency, and random QACTIVE. It checks the combiner's controller-side protocol on the
// bridge channel: QREQn falls only after the previous handshake completed (QACCEPTn high, QDENY
// low), rises only after an accept or a deny, and never changes while an answer is pending.
class qch_dev_agent;
  typedef enum {
    D_RUN,       // QACCEPTn high, QDENY low
    D_PEND_IN,   // QREQn fell, answer pending
    D_STOPPED,   // QACCEPTn low
    D_PEND_OUT,  // QREQn rose after an accept, QACCEPTn rise pending
    D_DENIED,    // QDENY high
    D_PEND_DR    // QREQn rose after a deny, QDENY fall pending
  } st_e;

  virtual qch_if vif;
  st_e           st;
  int unsigned   lat;
  // knobs
  int unsigned   lat_min     = 0;
  int unsigned   lat_max     = 12;
  int unsigned   deny_pct    = 25;
  int unsigned   act_pct     = 3;  // chance per cycle of a QACTIVE change
  // results
  int unsigned   n_entries   = 0;
  int unsigned   n_denies    = 0;
  bit            prev_qreqn;

  function new(virtual qch_if vif);
    this.vif = vif;
    reset_state();
  endfunction

  function void reset_state();
    st         = D_STOPPED;
    prev_qreqn = 1'b0;
  endfunction

  task run();
    forever begin
      bit qreqn;
      @(vif.cb);
      if (!vif.cb.rst_n) begin
        reset_state();
        vif.cb.dev_qacceptn <= 1'b0;
        vif.cb.dev_qdeny    <= 1'b0;
        continue;
      end
      qreqn = vif.cb.dev_qreqn;
      if (qch_util::urange(0, 99) < act_pct) vif.cb.dev_qactive <= ~vif.cb.dev_qactive;
      unique case (st)
        D_RUN: begin
          if (!qreqn) begin
            n_entries++;
            st  = D_PEND_IN;
            lat = qch_util::urange(lat_min, lat_max);
          end
        end
        D_STOPPED: begin
          if (qreqn) begin
            st  = D_PEND_OUT;
            lat = qch_util::urange(lat_min, lat_max);
          end
        end
        D_DENIED: begin
          if (qreqn) begin
            st  = D_PEND_DR;
            lat = qch_util::urange(lat_min, lat_max);
          end
        end
        D_PEND_IN:  if (qreqn) qch_util::fail("bridge QREQn rose before the entry answer");
        D_PEND_OUT: if (!qreqn) qch_util::fail("bridge QREQn fell before the exit answer");
        D_PEND_DR:  if (!qreqn) qch_util::fail("bridge QREQn fell before QDENY fell");
        default:    ;
      endcase
      // answers (a latency of 0 answers in the cycle after the QREQn change is seen)
      if (st == D_PEND_IN || st == D_PEND_OUT || st == D_PEND_DR) begin
        if (lat > 0) begin
          lat--;
        end else begin
          unique case (st)
            D_PEND_IN: begin
              if (qch_util::urange(0, 99) < deny_pct) begin
                n_denies++;
                vif.cb.dev_qdeny <= 1'b1;
                st = D_DENIED;
              end else begin
                vif.cb.dev_qacceptn <= 1'b0;
                st = D_STOPPED;
              end
            end
            D_PEND_OUT: begin
              vif.cb.dev_qacceptn <= 1'b1;
              st = D_RUN;
            end
            D_PEND_DR: begin
              vif.cb.dev_qdeny <= 1'b0;
              st = D_RUN;
            end
            default: ;
          endcase
        end
      end
    end
  endtask
endclass
