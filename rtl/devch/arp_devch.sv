// Device channel controller: LPI distributor of one power domain.
// Function : NUM_SLOT external slots (P-Channel, Q-Channel or absent, typed by slot_type_i at the
//            start of each request) then NUM_BRIDGE Q-Channel bridge slots (present where
//            BRG_MASK is set) run an entry (req.mode below ON) or an exit (ON). Expander mode
//            starts every present slot together; sequencer mode walks the chain one slot at a
//            time, exit in reverse. A deny on entry waits for every outstanding slot, then backs
//            out exactly the slots that accepted (sequencer mode: one at a time, in reverse).
//            Handshake timeout: a slot whose handshake is still incomplete timeout_i cycles after
//            its start gets one to_evt_o pulse; the handshake goes on and completes normally.
// Latency  : slots start in the cycle req rises (pins change one cycle later); in sequencer mode
//            the next slot starts in the cycle the previous one's response is seen; ack rises
//            one cycle after the last slot completes (after req with no slot present) and falls
//            one cycle after req falls. Device inputs pass arp_sync2 (two to three cycles);
//            bridge slot inputs come from the combiners in aon_clk and are used directly. A slot
//            started in cycle s and not complete by s+T-1 (T = timeout_i) pulses to_evt_o in s+T.
// Handshake: req_i/rsp_o four-phase level request/acknowledge; denied valid with ack.
module arp_devch
  import arp_pkg::*;
#(
    parameter int unsigned                  NUM_SLOT   = 2,
    parameter int unsigned                  NUM_BRIDGE = 2,
    parameter logic        [NUM_BRIDGE-1:0] BRG_MASK   = '0
) (
    // Always-on clock and reset
    input  logic                                                    aon_clk_i,
    input  logic                                                    aon_rst_ni,
    // Policy unit (four-phase)
    input  arp_devch_req_t                                          req_i,
    output arp_devch_rsp_t                                          rsp_o,
    // Configuration: slot types (arp_slot_e; 3 acts absent) and distributor mode
    input  logic           [           NUM_SLOT-1:0][          1:0] slot_type_i,
    input  arp_dist_e                                               dist_mode_i,
    // Highest mode asked by the activity of any present slot
    output arp_mode_e                                               act_o,
    // Handshake timeout (aon_clk cycles, 0 off) and its pulse per slot (external, then bridge)
    input  logic           [          TIMEOUT_W-1:0]                timeout_i,
    output logic           [NUM_SLOT+NUM_BRIDGE-1:0]                to_evt_o,
    // External slots: P-Channel (inputs asynchronous)
    output logic           [           NUM_SLOT-1:0]                preq_o,
    output logic           [           NUM_SLOT-1:0][ PSTATE_W-1:0] pstate_o,
    input  logic           [           NUM_SLOT-1:0]                paccept_i,
    input  logic           [           NUM_SLOT-1:0]                pdeny_i,
    input  logic           [           NUM_SLOT-1:0][PACTIVE_W-1:0] pactive_i,
    // External slots: Q-Channel (inputs asynchronous)
    output logic           [           NUM_SLOT-1:0]                qreqn_o,
    input  logic           [           NUM_SLOT-1:0]                qacceptn_i,
    input  logic           [           NUM_SLOT-1:0]                qdeny_i,
    input  logic           [           NUM_SLOT-1:0]                qactive_i,
    // Bridge slots: controller side of the Q-Channel combiners (aon_clk)
    output logic           [         NUM_BRIDGE-1:0]                brg_qreqn_o,
    input  logic           [         NUM_BRIDGE-1:0]                brg_qacceptn_i,
    input  logic           [         NUM_BRIDGE-1:0]                brg_qdeny_i,
    input  logic           [         NUM_BRIDGE-1:0]                brg_qactive_i
);

  `include "arp_assert.svh"

  // ----------------------------------------------------------------------------------------------
  // Elaboration checks
  // ----------------------------------------------------------------------------------------------
  if (NUM_SLOT < 1 || NUM_SLOT > MAX_SLOT) begin : g_chk_slot
    $error("arp_devch: NUM_SLOT out of range");
  end
  if (NUM_BRIDGE < 1 || NUM_BRIDGE > MAX_BRIDGE) begin : g_chk_brg
    $error("arp_devch: NUM_BRIDGE out of range");
  end

  localparam int unsigned NS = NUM_SLOT + NUM_BRIDGE;  // chain length

  typedef enum logic [1:0] {
    C_IDLE = 2'd0,  // no request
    C_FWD  = 2'd1,  // entry or exit handshakes of the request
    C_BACK = 2'd2,  // backing out the slots that accepted an entry
    C_ACK  = 2'd3   // acknowledge high until req falls
  } ctl_st_e;

  // ----------------------------------------------------------------------------------------------
  // Input synchronizers (external slots only)
  // ----------------------------------------------------------------------------------------------
  logic [NUM_SLOT-1:0]                paccept_s;
  logic [NUM_SLOT-1:0]                pdeny_s;
  logic [NUM_SLOT-1:0][PACTIVE_W-1:0] pactive_s;
  logic [NUM_SLOT-1:0]                qacceptn_s;
  logic [NUM_SLOT-1:0]                qdeny_s;
  logic [NUM_SLOT-1:0]                qactive_s;

  arp_sync2 #(
      .WIDTH    (2 * NUM_SLOT),
      .RESET_VAL('0)
  ) u_sync_p (
      .clk_i (aon_clk_i),
      .rst_ni(aon_rst_ni),
      .d_i   ({paccept_i, pdeny_i}),
      .q_o   ({paccept_s, pdeny_s})
  );

  arp_sync2 #(
      .WIDTH    (PACTIVE_W * NUM_SLOT),
      .RESET_VAL('0)
  ) u_sync_pactive (
      .clk_i (aon_clk_i),
      .rst_ni(aon_rst_ni),
      .d_i   (pactive_i),
      .q_o   (pactive_s)
  );

  // Devices reset with QACCEPTn low: the synchronizer resets to that level.
  arp_sync2 #(
      .WIDTH    (3 * NUM_SLOT),
      .RESET_VAL('0)
  ) u_sync_q (
      .clk_i (aon_clk_i),
      .rst_ni(aon_rst_ni),
      .d_i   ({qacceptn_i, qdeny_i, qactive_i}),
      .q_o   ({qacceptn_s, qdeny_s, qactive_s})
  );

  // ----------------------------------------------------------------------------------------------
  // Slot types: external slots from the register, bridge slots from the topology
  // ----------------------------------------------------------------------------------------------
  arp_slot_e [NS-1:0] kind_now;  // types as configured now (sampled at the start of a request)
  arp_slot_e [NS-1:0] kind_q;  // types of the request in progress
  arp_slot_e [NS-1:0] kind_cur;  // types the engines use in this cycle
  logic      [NS-1:0] present_now;

  for (genvar s = 0; s < NUM_SLOT; s++) begin : g_kind_ext
    always_comb begin
      unique case (slot_type_i[s])
        2'd1:    kind_now[s] = SLOT_PCH;
        2'd2:    kind_now[s] = SLOT_QCH;
        default: kind_now[s] = SLOT_ABSENT;
      endcase
    end
  end
  for (genvar b = 0; b < NUM_BRIDGE; b++) begin : g_kind_brg
    assign kind_now[NUM_SLOT+b] = BRG_MASK[b] ? SLOT_QCH : SLOT_ABSENT;
  end
  function automatic logic [NS-1:0] kind_present(arp_slot_e [NS-1:0] k);
    logic [NS-1:0] r;
    for (int unsigned i = 0; i < NS; i++) r[i] = (k[i] != SLOT_ABSENT);
    return r;
  endfunction

  assign present_now = kind_present(kind_now);

  // ----------------------------------------------------------------------------------------------
  // Controller registers and request decode
  // ----------------------------------------------------------------------------------------------
  ctl_st_e                state_q;
  ctl_st_e                state_d;
  logic    [      NS-1:0] todo_q;  // slots still to be started in this phase
  logic    [      NS-1:0] todo_d;
  logic    [      NS-1:0] acc_q;  // slots that accepted the entry
  logic    [      NS-1:0] acc_d;
  logic                   deny_q;  // a slot denied the entry
  logic                   deny_d;
  logic                   entry_q;  // the request is an entry
  logic                   seqm_q;  // sequencer mode for this request
  logic    [PSTATE_W-1:0] pstate_tgt_q;  // PSTATE of the requested mode
  logic                   ack_q;
  logic                   ack_d;
  logic                   denied_q;
  logic                   denied_d;

  logic                   idle;
  logic                   req_new;  // a request starts in this cycle
  logic                   cur_entry;
  logic                   cur_seqm;
  logic    [PSTATE_W-1:0] cur_pstate;
  logic    [      NS-1:0] cur_todo;
  logic                   fwd;  // forward phase (including the request's first cycle)
  logic                   back;

  assign idle       = (state_q == C_IDLE);
  assign req_new    = idle && req_i.req;
  assign cur_entry  = idle ? (req_i.mode != MODE_ON) : entry_q;
  assign cur_seqm   = idle ? (dist_mode_i == DIST_SEQUENCER) : seqm_q;
  assign cur_pstate = idle ? arp_mode_pstate(req_i.mode) : pstate_tgt_q;
  assign cur_todo   = idle ? (req_new ? present_now : '0) : todo_q;
  assign kind_cur   = idle ? kind_now : kind_q;
  assign fwd        = req_new || (state_q == C_FWD);
  assign back       = (state_q == C_BACK);

  // ----------------------------------------------------------------------------------------------
  // Slot engines
  // ----------------------------------------------------------------------------------------------
  logic [NS-1:0] eng_start;
  logic [NS-1:0] eng_busy;
  logic [NS-1:0] eng_done;
  logic [NS-1:0] eng_deny;

  for (genvar s = 0; s < NUM_SLOT; s++) begin : g_ext
    arp_devch_slot u_slot (
        .aon_clk_i (aon_clk_i),
        .aon_rst_ni(aon_rst_ni),
        .kind_i    (kind_cur[s]),
        .start_i   (eng_start[s]),
        .exit_i    (back || !cur_entry),
        .back_i    (back),
        .pstate_i  (cur_pstate),
        .busy_o    (eng_busy[s]),
        .done_o    (eng_done[s]),
        .deny_o    (eng_deny[s]),
        .preq_o    (preq_o[s]),
        .pstate_o  (pstate_o[s]),
        .paccept_i (paccept_s[s]),
        .pdeny_i   (pdeny_s[s]),
        .qreqn_o   (qreqn_o[s]),
        .qacceptn_i(qacceptn_s[s]),
        .qdeny_i   (qdeny_s[s])
    );
  end

  // A bridge slot outside BRG_MASK has no engine: its QREQn is tied low (the reset level) and
  // its inputs are ignored.
  for (genvar b = 0; b < NUM_BRIDGE; b++) begin : g_brg
    if (BRG_MASK[b]) begin : g_on
      logic                unused_preq;
      logic [PSTATE_W-1:0] unused_pstate;
      arp_devch_slot u_slot (
          .aon_clk_i (aon_clk_i),
          .aon_rst_ni(aon_rst_ni),
          .kind_i    (kind_cur[NUM_SLOT+b]),
          .start_i   (eng_start[NUM_SLOT+b]),
          .exit_i    (back || !cur_entry),
          .back_i    (back),
          .pstate_i  (cur_pstate),
          .busy_o    (eng_busy[NUM_SLOT+b]),
          .done_o    (eng_done[NUM_SLOT+b]),
          .deny_o    (eng_deny[NUM_SLOT+b]),
          .preq_o    (unused_preq),
          .pstate_o  (unused_pstate),
          .paccept_i (1'b0),
          .pdeny_i   (1'b0),
          .qreqn_o   (brg_qreqn_o[b]),
          .qacceptn_i(brg_qacceptn_i[b]),
          .qdeny_i   (brg_qdeny_i[b])
      );
    end else begin : g_off
      logic unused_brg_in;
      assign unused_brg_in             = ^{brg_qacceptn_i[b], brg_qdeny_i[b], brg_qactive_i[b],
                                           eng_start[NUM_SLOT+b]};
      assign brg_qreqn_o[b] = 1'b0;
      assign eng_busy[NUM_SLOT+b] = 1'b0;
      assign eng_done[NUM_SLOT+b] = 1'b0;
      assign eng_deny[NUM_SLOT+b] = 1'b0;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Start selection: expander mode starts every remaining slot together; sequencer mode starts
  // one slot at a time once no other slot is busy (lowest first for entry, highest first for exit
  // and back-out). A deny stops further starts of the forward phase.
  // ----------------------------------------------------------------------------------------------
  function automatic logic [NS-1:0] pick_low(logic [NS-1:0] v);
    logic [NS-1:0] r;
    logic          found;
    r     = '0;
    found = 1'b0;
    for (int unsigned i = 0; i < NS; i++) begin
      if (v[i] && !found) begin
        r[i]  = 1'b1;
        found = 1'b1;
      end
    end
    return r;
  endfunction

  function automatic logic [NS-1:0] pick_high(logic [NS-1:0] v);
    logic [NS-1:0] r;
    logic          found;
    r     = '0;
    found = 1'b0;
    for (int i = NS - 1; i >= 0; i--) begin
      if (v[i] && !found) begin
        r[i]  = 1'b1;
        found = 1'b1;
      end
    end
    return r;
  endfunction

  logic          still_busy;  // some slot stays busy after this cycle
  logic          deny_now;  // an entry deny completes in this cycle
  logic          stop;  // no more forward starts
  logic          can_start;
  logic [NS-1:0] acc_now;
  logic [NS-1:0] pick;

  assign still_busy = |(eng_busy & ~eng_done);
  assign deny_now   = fwd && cur_entry && |(eng_done & eng_deny);
  // A P-Channel deny of an exit counts as done: the slot stays at its old PSTATE.
  assign acc_now    = (fwd && cur_entry) ? (eng_done & ~eng_deny) : '0;
  assign stop       = fwd && (deny_q || deny_now);
  assign can_start  = (fwd || back) && !still_busy && !stop;
  assign pick       = (fwd && cur_entry) ? pick_low(cur_todo) : pick_high(cur_todo);
  assign eng_start  = can_start ? (cur_seqm ? pick : cur_todo) : '0;

  // ----------------------------------------------------------------------------------------------
  // Controller state machine
  // ----------------------------------------------------------------------------------------------
  always_comb begin : p_fsm
    state_d  = state_q;
    todo_d   = cur_todo & ~eng_start;
    acc_d    = (req_new ? '0 : acc_q) | acc_now;
    deny_d   = (req_new ? 1'b0 : deny_q) | deny_now;
    denied_d = denied_q;
    unique case (state_q)
      C_IDLE, C_FWD: begin
        if (req_new || state_q == C_FWD) begin
          if (deny_d) begin
            if (!still_busy) begin
              if (acc_d != '0) begin
                todo_d  = acc_d;
                state_d = C_BACK;
              end else begin
                denied_d = 1'b1;
                state_d  = C_ACK;
              end
            end else begin
              state_d = C_FWD;
            end
          end else if (todo_d == '0 && !still_busy && eng_start == '0) begin
            denied_d = 1'b0;
            state_d  = C_ACK;
          end else begin
            state_d = C_FWD;
          end
        end
      end
      C_BACK: begin
        if (todo_d == '0 && !still_busy && eng_start == '0) begin
          denied_d = 1'b1;
          state_d  = C_ACK;
        end
      end
      C_ACK: begin
        if (!req_i.req) state_d = C_IDLE;
      end
      default: state_d = C_IDLE;
    endcase
  end

  assign ack_d = (state_d == C_ACK);

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      state_q  <= C_IDLE;
      todo_q   <= '0;
      acc_q    <= '0;
      deny_q   <= 1'b0;
      ack_q    <= 1'b0;
      denied_q <= 1'b0;
    end else begin
      state_q  <= state_d;
      todo_q   <= todo_d;
      acc_q    <= acc_d;
      deny_q   <= deny_d;
      ack_q    <= ack_d;
      denied_q <= denied_d;
    end
  end

  // Request parameters: captured at the start of each request.
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      kind_q       <= {NS{SLOT_ABSENT}};
      entry_q      <= 1'b0;
      seqm_q       <= 1'b0;
      pstate_tgt_q <= PSTATE_OFF;
    end else if (req_new) begin
      kind_q       <= kind_now;
      entry_q      <= cur_entry;
      seqm_q       <= cur_seqm;
      pstate_tgt_q <= cur_pstate;
    end
  end

  assign rsp_o.ack    = ack_q;
  assign rsp_o.denied = denied_q;

  // ----------------------------------------------------------------------------------------------
  // Handshake timeout. A slot starts only when no other slot stays busy past that cycle (in
  // expander mode every slot of a phase starts in one cycle), so every handshake still in
  // progress began at the last start: one counter per domain, restarted at each start, times
  // them all. Each start arms one pulse; a handshake that is late keeps running (the LPI rules
  // do not allow a request to be withdrawn before its response).
  // ----------------------------------------------------------------------------------------------
  localparam logic [TIMEOUT_W-1:0] TO_MAX = '1;

  logic [TIMEOUT_W-1:0] to_cnt_q;  // cycles since the last start (saturating)
  logic [TIMEOUT_W-1:0] to_cnt_d;
  logic                 to_fired_q;  // the pulse of the last start has been given
  logic                 to_fired_d;
  logic [       NS-1:0] to_evt_q;
  logic [       NS-1:0] to_evt_d;
  logic [TIMEOUT_W-1:0] to_waited;  // cycles the handshakes in progress have waited before this
  logic                 to_armed;
  logic [       NS-1:0] to_pend;  // handshakes still incomplete at the end of this cycle
  logic                 to_fire;

  assign to_waited = (eng_start != '0) ? '0 : to_cnt_q;
  assign to_armed  = (eng_start != '0) || !to_fired_q;
  assign to_pend   = (eng_busy & ~eng_done) | eng_start;
  assign to_fire   = to_armed && (timeout_i != '0) && (to_waited == timeout_i - TIMEOUT_W'(1));

  always_comb begin : p_timeout
    to_cnt_d   = (to_waited == TO_MAX) ? TO_MAX : to_waited + TIMEOUT_W'(1);
    to_fired_d = !to_armed || to_fire;
    to_evt_d   = to_fire ? to_pend : '0;
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      to_cnt_q   <= '0;
      to_fired_q <= 1'b1;
      to_evt_q   <= '0;
    end else begin
      to_cnt_q   <= to_cnt_d;
      to_fired_q <= to_fired_d;
      to_evt_q   <= to_evt_d;
    end
  end

  assign to_evt_o = to_evt_q;

  // ----------------------------------------------------------------------------------------------
  // Activity: a P-Channel slot asks every mode whose PACTIVE bit is set, a Q-Channel or bridge
  // slot asks ON while QACTIVE is high; act_o is the highest mode asked (registered).
  // ----------------------------------------------------------------------------------------------
  logic      [PACTIVE_W-1:0] ask;
  arp_mode_e                 act_d;
  arp_mode_e                 act_q;

  always_comb begin : p_ask
    ask = '0;
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      if (kind_now[s] == SLOT_PCH) ask = ask | pactive_s[s];
      if (kind_now[s] == SLOT_QCH && qactive_s[s]) ask[MODE_ON] = 1'b1;
    end
    for (int unsigned b = 0; b < NUM_BRIDGE; b++) begin
      if (BRG_MASK[b] && brg_qactive_i[b]) ask[MODE_ON] = 1'b1;
    end
  end

  always_comb begin : p_act
    act_d = MODE_OFF;
    if (ask[MODE_ON]) act_d = MODE_ON;
    else if (ask[MODE_FULL_RET]) act_d = MODE_FULL_RET;
    else if (ask[MODE_MEM_RET]) act_d = MODE_MEM_RET;
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      act_q <= MODE_OFF;
    end else begin
      act_q <= act_d;
    end
  end

  assign act_o = act_q;

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  // Four-phase handshake with the policy unit
  `ARP_ASSERT(a_req_hold, $fell(req_i.req) |-> $past(ack_q), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_req_mode, req_i.req && $past(req_i.req) |-> $stable(req_i.mode), aon_clk_i,
              aon_rst_ni)
  `ARP_ASSERT(a_ack_rise, $rose(ack_q) |-> $past(req_i.req), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_ack_fall, $fell(ack_q) |-> $past(!req_i.req), aon_clk_i, aon_rst_ni)
  // Sequencer mode: at most one slot busy; no engine starts outside a request.
  `ARP_ASSERT_EXPR(a_seq_one, !seqm_q || idle || $onehot0(eng_busy), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_start_in_req, (eng_start == '0) || req_i.req, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_start_present, (eng_start & ~kind_present(kind_cur)) == '0, aon_clk_i,
                   aon_rst_ni)
  // Back-out touches only slots that accepted; nothing is busy while acknowledging.
  `ARP_ASSERT_EXPR(a_back_acc, !back || ((todo_q & ~acc_q) == '0), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_ack_quiet, !ack_q || (eng_busy == '0), aon_clk_i, aon_rst_ni)
  // Timeout pulses only for slots that are present and busy, at most one per handshake
  `ARP_ASSERT_EXPR(a_to_busy, (to_evt_q & ~eng_busy) == '0, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_to_once, to_fire |=> !to_armed || (eng_start != '0), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_known_rsp, {rsp_o, act_o, to_evt_o}, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_known_pins, {preq_o, pstate_o, qreqn_o, brg_qreqn_o}, aon_clk_i, aon_rst_ni)

endmodule
