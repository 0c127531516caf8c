// Q-Channel device model for one device slot, bridge or clock (LPI Q-Channel, device side).
// Entry (QREQn low): after a latency, accept (QACCEPTn low) or deny (QDENY high). Exit (QREQn
// high): after a latency, QACCEPTn high; after a deny, QDENY low. It resets with QACCEPTn low and
// QDENY low, never drives QDENY high with QACCEPTn low, and changes a response only after the
// request it answers. QACTIVE is fixed or toggles at random. A hold (hold set by a test) keeps a
// response due from coming until it is cleared (a stuck device). Called once per aon_clk cycle.
class arp_qch_dev;
  typedef enum {
    Q_STOPPED,
    Q_EXIT,
    Q_RUN,
    Q_ENTRY,
    Q_DENIED,
    Q_DENY_EXIT
  } q_state_e;

  string       name;
  // Behaviour
  int unsigned deny_pct;  // chance of a deny on an entry (percent)
  int unsigned lat_min;  // response latency range, aon_clk cycles
  int unsigned lat_max;
  int          force_next;  // -1 random, 0 accept, 1 deny: for the next entry only
  bit          active_rand;  // QACTIVE toggles at random
  int unsigned active_pct;  // chance per cycle of a QACTIVE toggle
  bit          active_val;  // QACTIVE when not random
  bit          hold;  // no response is given while set
  // Outputs
  logic        qacceptn;
  logic        qdeny;
  logic        qactive;
  // State
  q_state_e    state;
  int unsigned cnt;
  bit          deny_now;
  logic        qreqn_prev;
  // Statistics
  int unsigned n_accept;
  int unsigned n_deny;
  int unsigned n_exit;
  longint      t_accept_fall;  // aon cycle of the last QACCEPTn fall
  realtime     t_accept_fall_rt;  // and its time
  longint      cycle;

  function new(string name);
    this.name   = name;
    deny_pct    = 0;
    lat_min     = 0;
    lat_max     = 0;
    force_next  = -1;
    active_rand = 1'b0;
    active_pct  = 5;
    active_val  = 1'b1;
    hold        = 1'b0;
    reset();
  endfunction

  function void reset();
    qacceptn         = 1'b0;
    qdeny            = 1'b0;
    qactive          = active_val;
    state            = Q_STOPPED;
    cnt              = 0;
    deny_now         = 1'b0;
    qreqn_prev       = 1'b0;
    n_accept         = 0;
    n_deny           = 0;
    n_exit           = 0;
    t_accept_fall    = -1;
    t_accept_fall_rt = -1.0;
    cycle            = 0;
  endfunction

  function int unsigned pick_lat();
    if (lat_max <= lat_min) return lat_min;
    return $urandom_range(lat_max, lat_min);
  endfunction

  // One aon_clk cycle: sample QREQn, update the outputs.
  function void tick(logic qreqn);
    cycle++;
    if (active_rand) begin
      if ($urandom_range(99, 0) < active_pct) qactive = ~qactive;
    end else begin
      qactive = active_val;
    end
    case (state)
      Q_STOPPED:
      if (qreqn === 1'b1) begin
        state = Q_EXIT;
        cnt   = pick_lat();
      end
      Q_RUN:
      if (qreqn === 1'b0) begin
        state = Q_ENTRY;
        cnt   = pick_lat();
        if (force_next >= 0) deny_now = (force_next == 1);
        else deny_now = ($urandom_range(99, 0) < deny_pct);
        force_next = -1;
      end
      Q_DENIED:
      if (qreqn === 1'b1) begin
        state = Q_DENY_EXIT;
        cnt   = pick_lat();
      end
      default: ;
    endcase
    // Responses (a latency of zero answers in the cycle the request is seen)
    if (state inside {Q_EXIT, Q_ENTRY, Q_DENY_EXIT} && !hold) begin
      if (cnt > 0) begin
        cnt--;
      end else begin
        case (state)
          Q_EXIT: begin
            qacceptn = 1'b1;
            state    = Q_RUN;
            n_exit++;
          end
          Q_ENTRY:
          if (deny_now) begin
            qdeny = 1'b1;
            state = Q_DENIED;
            n_deny++;
          end else begin
            qacceptn         = 1'b0;
            state            = Q_STOPPED;
            t_accept_fall    = cycle;
            t_accept_fall_rt = $realtime;
            n_accept++;
          end
          default: begin
            qdeny = 1'b0;
            state = Q_RUN;
          end
        endcase
      end
    end
    qreqn_prev = qreqn;
  endfunction

  // True while the device is quiescent (accepted entry, not yet exited).
  function bit quiesced();
    return state == Q_STOPPED;
  endfunction
endclass
