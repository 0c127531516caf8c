// P-Channel device model for one device slot (LPI P-Channel, device side). On PREQ high it takes
// PSTATE, and after a latency accepts (PACCEPT high, the state becomes PSTATE) or, for an entry to
// a state below ON only, denies (PDENY high). After PREQ falls it drops the response after a
// latency. PACTIVE (bit per mode) is fixed or random. Called once per aon_clk cycle.
class arp_pch_dev;
  typedef enum {
    P_IDLE,
    P_REQ,
    P_RESP,
    P_DROP
  } p_state_e;

  localparam logic [3:0] PS_OFF = 4'h0;
  localparam logic [3:0] PS_MEM_RET = 4'h2;
  localparam logic [3:0] PS_FULL_RET = 4'h5;
  localparam logic [3:0] PS_ON = 4'h8;

  string             name;
  int unsigned       deny_pct;
  int unsigned       lat_min;
  int unsigned       lat_max;
  int                force_next;  // -1 random, 0 accept, 1 deny: for the next entry only
  bit                active_rand;
  logic        [3:0] active_val;
  // Outputs
  logic              paccept;
  logic              pdeny;
  logic        [3:0] pactive;
  // State
  p_state_e          state;
  int unsigned       cnt;
  bit                deny_now;
  logic        [3:0] cur_pstate;  // state the device is in (last accepted PSTATE)
  logic        [3:0] req_pstate;
  int unsigned       n_accept;
  int unsigned       n_deny;
  int unsigned       n_bad_pstate;

  function new(string name);
    this.name   = name;
    deny_pct    = 0;
    lat_min     = 0;
    lat_max     = 0;
    force_next  = -1;
    active_rand = 1'b0;
    active_val  = 4'b1000;
    reset();
  endfunction

  function void reset();
    paccept      = 1'b0;
    pdeny        = 1'b0;
    pactive      = active_val;
    state        = P_IDLE;
    cnt          = 0;
    deny_now     = 1'b0;
    cur_pstate   = PS_OFF;
    req_pstate   = PS_OFF;
    n_accept     = 0;
    n_deny       = 0;
    n_bad_pstate = 0;
  endfunction

  function int unsigned pick_lat();
    if (lat_max <= lat_min) return lat_min;
    return $urandom_range(lat_max, lat_min);
  endfunction

  function void tick(logic preq, logic [3:0] pstate);
    if (active_rand) begin
      if ($urandom_range(99, 0) < 5) pactive = 4'($urandom_range(15, 0));
    end else begin
      pactive = active_val;
    end
    case (state)
      P_IDLE:
      if (preq === 1'b1) begin
        req_pstate = pstate;
        if (!(pstate inside {PS_OFF, PS_MEM_RET, PS_FULL_RET, PS_ON})) n_bad_pstate++;
        state = P_REQ;
        cnt   = pick_lat();
        if (pstate == PS_ON) deny_now = 1'b0;
        else if (force_next >= 0) deny_now = (force_next == 1);
        else deny_now = ($urandom_range(99, 0) < deny_pct);
        if (pstate != PS_ON) force_next = -1;
      end
      P_RESP:
      if (preq === 1'b0) begin
        state = P_DROP;
        cnt   = pick_lat();
      end
      default: ;
    endcase
    if (state inside {P_REQ, P_DROP}) begin
      if (cnt > 0) begin
        cnt--;
      end else if (state == P_REQ) begin
        if (deny_now) begin
          pdeny = 1'b1;
          n_deny++;
        end else begin
          paccept    = 1'b1;
          cur_pstate = req_pstate;
          n_accept++;
        end
        state = P_RESP;
      end else begin
        paccept = 1'b0;
        pdeny   = 1'b0;
        state   = P_IDLE;
      end
    end
  endfunction
endclass
