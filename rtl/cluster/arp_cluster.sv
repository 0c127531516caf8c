// Cluster idle unit: last-man-down coordination of one cluster domain and its member domains.
// Function : once every member is down (need_on low, not busy, no fault) for max(1, hyst)
//            consecutive cycles, holds the cluster domain's own target at the idle mode (hold_o);
//            releases the hold when a member wants up (need_on high), when the cluster domain's
//            transition is denied or faults, and on a change of the cluster domain or member set.
//            Checks the configuration (domain range, idle mode, member count, every member a
//            dependency child of the cluster domain, domain shared); on an error it stays idle.
//            Reports the state, the member-down bits and the cluster domain's down entries and
//            aborts as events.
// Latency  : three register stages from the policy units' outputs to the state (member views,
//            reductions and error, state): a member's need_on in cycle t drops the hold in t+3;
//            the last member down in t raises it in t + 2 + max(1, hyst). The error is judged
//            only on causes of the configuration in force: 2 cycles after the last change of the
//            member set or idle mode, 3 after one of the cluster domain or a rise of the enable
//            (the shared flag lags them by a cycle); meanwhile it holds. Events follow the
//            decision by one cycle.
// Handshake: none: hold_o is a level decoded from flops; evt_o fields are one-cycle pulses.
module arp_cluster
  import arp_pkg::*;
#(
    parameter int unsigned NUM_PD     = 3,
    parameter int unsigned NUM_MEMBER = 2
) (
    // Always-on clock and reset
    input  logic                                 aon_clk_i,
    input  logic                                 aon_rst_ni,
    // Configuration from the register file, and the shared-domain check across clusters
    input  arp_cl_cfg_t                          cfg_i,
    input  logic                                 shared_i,
    // Policy units of every domain: dependency need, status and event pulses
    input  logic        [NUM_PD-1:0]             need_on_i,
    input  arp_pd_sts_t [NUM_PD-1:0]             pd_sts_i,
    input  arp_pd_evt_t [NUM_PD-1:0]             pd_evt_i,
    // Dependency table, [child][parent]
    input  logic        [NUM_PD-1:0][NUM_PD-1:0] dep_row_i,
    // Hold of the cluster domain's own target (level), its idle mode and the domain index
    output logic                                 hold_o,
    output arp_mode_e                            hold_mode_o,
    output logic        [NUM_PD-1:0]             hold_dom_o,
    // Status and event pulses to the register file
    output arp_cl_sts_t                          sts_o,
    output arp_cl_evt_t                          evt_o
);

  `include "arp_assert.svh"

  // ----------------------------------------------------------------------------------------------
  // Elaboration checks
  // ----------------------------------------------------------------------------------------------
  if (NUM_PD < 2 || NUM_PD > MAX_PD) begin : g_chk_num_pd
    $error("arp_cluster: NUM_PD out of range");
  end
  if (NUM_MEMBER < 1 || NUM_MEMBER > NUM_PD - 1) begin : g_chk_num_member
    $error("arp_cluster: NUM_MEMBER out of range");
  end

  localparam int unsigned CNT_W = $clog2(NUM_PD + 1);  // member count
  localparam logic [CNT_W-1:0] MEMBER_MAX = CNT_W'(NUM_MEMBER);
  localparam logic [CL_HYST_W-1:0] HYST_ONE = CL_HYST_W'(1);

  // ----------------------------------------------------------------------------------------------
  // Stage 1: member views, the dependency column of the cluster domain, the member count and the
  // cluster domain's status, all registered
  // ----------------------------------------------------------------------------------------------
  logic      [  NUM_PD-1:0] members;  // member set, configured domains only
  logic                     dom_in;  // the cluster domain index names a domain
  logic      [  NUM_PD-1:0] mdown_d;
  logic      [  NUM_PD-1:0] mup_d;
  logic      [  NUM_PD-1:0] child_d;
  logic      [   CNT_W-1:0] nmem_d;
  logic                     chg_d;  // cluster domain or member set changed

  logic      [  NUM_PD-1:0] mdown_q;  // member d down
  logic      [  NUM_PD-1:0] mup_q;  // member d wants up
  logic      [  NUM_PD-1:0] child_q;  // domain d is a dependency child of the cluster domain
  logic      [  NUM_PD-1:0] mem_q;  // member set of the stage-1 views
  logic      [PD_IDX_W-1:0] dom_q;  // cluster domain of the stage-1 views
  arp_mode_e                mode_q;  // idle mode of the stage-1 views
  logic                     chg_q;  // the stage-1 views belong to a new domain or member set
  logic                     cfg_new_d;  // domain, member set or idle mode differs from last cycle's
  logic                     cfg_new_q;  // ... in the previous cycle
  logic                     dom_new_q;  // the domain changed in the previous cycle
  logic                     dom_new2_q;  // ... two cycles ago
  logic                     en_q;  // the enable of the previous cycle
  logic                     en_new_d;  // the enable rose in this cycle
  logic                     en_new_q;  // ... in the previous cycle
  logic                     en_new2_q;  // ... two cycles ago
  logic                     dom_bad_q;
  logic                     mode_bad_q;
  logic                     cnt_bad_q;
  logic                     shared_q;
  arp_mode_e                cd_cur_q;  // cluster domain: settled mode
  arp_mode_e                cd_prev_q;  // ... and that of the previous cycle
  logic                     cd_busy_q;
  logic                     cd_fault_q;
  logic                     cd_denied_q;  // ... result events
  logic                     cd_flt_evt_q;
  logic                     cd_abort_q;

  assign members = cfg_i.members[NUM_PD-1:0];
  assign dom_in  = 32'(cfg_i.dom) < NUM_PD;

  // One-hot select of the cluster domain (all zero for an index past NUM_PD)
  logic [NUM_PD-1:0] dom_sel;

  always_comb begin : p_dom_sel
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      dom_sel[d] = (32'(cfg_i.dom) == d);
    end
  end

  always_comb begin : p_member_view
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      mdown_d[d] = members[d] && !need_on_i[d] && !pd_sts_i[d].busy && !pd_sts_i[d].fault;
      mup_d[d]   = members[d] && need_on_i[d];
      child_d[d] = |(dep_row_i[d] & dom_sel);
    end
  end

  // Status and result events of the cluster domain: AND-OR multiplexers over the domains. An
  // index past NUM_PD selects nothing and reads as a domain in ON that never reports.
  arp_mode_e cd_cur_d;
  logic      cd_busy_d;
  logic      cd_fault_d;
  logic      cd_denied_d;
  logic      cd_flt_evt_d;
  logic      cd_abort_d;

  always_comb begin : p_cd_mux
    cd_cur_d     = dom_in ? MODE_OFF : MODE_ON;
    cd_busy_d    = 1'b0;
    cd_fault_d   = 1'b0;
    cd_denied_d  = 1'b0;
    cd_flt_evt_d = 1'b0;
    cd_abort_d   = 1'b0;
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      if (dom_sel[d]) begin
        cd_cur_d     = arp_mode_e'(cd_cur_d | pd_sts_i[d].cur_mode);
        cd_busy_d    = cd_busy_d | pd_sts_i[d].busy;
        cd_fault_d   = cd_fault_d | pd_sts_i[d].fault;
        cd_denied_d  = cd_denied_d | pd_evt_i[d].denied;
        cd_flt_evt_d = cd_flt_evt_d | pd_evt_i[d].fault;
        cd_abort_d   = cd_abort_d | pd_evt_i[d].aborted;
      end
    end
  end

  always_comb begin : p_member_count
    nmem_d = '0;
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      nmem_d = nmem_d + CNT_W'(members[d]);
    end
  end

  assign chg_d     = (cfg_i.dom != dom_q) || (members != mem_q);
  assign cfg_new_d = chg_d || (cfg_i.idle_mode != mode_q);
  assign en_new_d  = cfg_i.enable && !en_q;

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      mdown_q    <= '0;
      mup_q      <= '0;
      child_q    <= '0;
      mem_q      <= '0;
      dom_q      <= '0;
      mode_q     <= MODE_OFF;
      chg_q      <= 1'b0;
      cfg_new_q  <= 1'b0;
      dom_new_q  <= 1'b0;
      dom_new2_q <= 1'b0;
      en_q       <= 1'b0;
      en_new_q   <= 1'b0;
      en_new2_q  <= 1'b0;
      dom_bad_q  <= 1'b0;
      mode_bad_q <= 1'b0;
      cnt_bad_q  <= 1'b0;
      shared_q   <= 1'b0;
    end else begin
      mdown_q    <= mdown_d;
      mup_q      <= mup_d;
      child_q    <= child_d;
      mem_q      <= members;
      dom_q      <= cfg_i.dom;
      mode_q     <= cfg_i.idle_mode;
      chg_q      <= chg_d;
      cfg_new_q  <= cfg_new_d;
      dom_new_q  <= (cfg_i.dom != dom_q);
      dom_new2_q <= dom_new_q;
      en_q       <= cfg_i.enable;
      en_new_q   <= en_new_d;
      en_new2_q  <= en_new_q;
      dom_bad_q  <= !dom_in || |(members & dom_sel);
      mode_bad_q <= (cfg_i.idle_mode == MODE_ON);
      cnt_bad_q  <= (nmem_d == '0) || (nmem_d > MEMBER_MAX);
      shared_q   <= shared_i;
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      cd_cur_q     <= MODE_OFF;
      cd_prev_q    <= MODE_OFF;
      cd_busy_q    <= 1'b0;
      cd_fault_q   <= 1'b0;
      cd_denied_q  <= 1'b0;
      cd_flt_evt_q <= 1'b0;
      cd_abort_q   <= 1'b0;
    end else begin
      cd_cur_q     <= cd_cur_d;
      cd_prev_q    <= cd_cur_q;
      cd_busy_q    <= cd_busy_d;
      cd_fault_q   <= cd_fault_d;
      cd_denied_q  <= cd_denied_d;
      cd_flt_evt_q <= cd_flt_evt_d;
      cd_abort_q   <= cd_abort_d;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Stage 2: every member down, some member up, the configuration error
  // ----------------------------------------------------------------------------------------------
  logic        all_down_q;
  logic        any_up_q;
  arp_cl_err_t cause_q;
  arp_cl_err_t cause_d;

  always_comb begin : p_cause
    cause_d.dom       = dom_bad_q;
    cause_d.mode      = mode_bad_q;
    cause_d.count     = cnt_bad_q;
    cause_d.not_child = |(mem_q & ~child_q);
    cause_d.shared    = shared_q;
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      all_down_q <= 1'b0;
      any_up_q   <= 1'b0;
      cause_q    <= '0;
    end else begin
      all_down_q <= &(mdown_q | ~mem_q);
      any_up_q   <= |mup_q;
      cause_q    <= cause_d;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Stage 3: state machine and residency counter
  // ----------------------------------------------------------------------------------------------
  arp_cl_state_e                 st_q;
  arp_cl_state_e                 st_d;
  logic          [CL_HYST_W-1:0] cnt_q;
  logic          [CL_HYST_W-1:0] cnt_d;
  logic                          stale;  // cause_q may still be the old configuration's
  arp_cl_err_t                   cause_pres;  // causes presented: the configuration in force
  arp_cl_err_t                   cause_pres_q;  // ... in the previous cycle
  logic                          err;  // configuration error of an enabled cluster
  logic                          err_q;  // ... in the previous cycle
  logic          [CL_HYST_W-1:0] hyst;  // max(1, CL_HYST)
  logic                          cnt_done;  // the residency count reaches the hysteresis
  logic                          cd_left;  // the cluster domain's transition was denied or faulted
  logic                          cd_down;  // the cluster domain settled below ON
  logic                          active;  // state not IDLE and the views belong to it
  arp_cl_evt_t                   evt_q;
  arp_cl_evt_t                   evt_d;

  // cause_q of cycle c is computed from the configuration of c-2 (and the shared flag from the
  // enables and domains of c-3, one register in the register file). After a change of the
  // domain, member set or idle mode, and after a rise of the enable, the causes are judged only
  // once the pipeline holds the new configuration's; until then the presented causes keep their
  // previous value (zero if the cluster was disabled), so a write that enables a cluster and
  // names a new domain raises nothing from the old domain's causes, a cluster enabled on a
  // domain that another enabled cluster names stays in IDLE until the shared flag counts its
  // enable (so it never holds that domain), and a rewrite of a cluster in error does not drop
  // and raise the error again.
  assign stale = cfg_new_d || cfg_new_q || dom_new2_q || en_new_d || en_new_q || en_new2_q;

  always_comb begin : p_cause_pres
    if (!cfg_i.enable) begin
      cause_pres = '0;
    end else if (stale) begin
      cause_pres = cause_pres_q;
    end else begin
      cause_pres = cause_q;
    end
  end

  assign err      = (cause_pres != '0);
  assign hyst     = (cfg_i.hyst == '0) ? HYST_ONE : cfg_i.hyst;
  assign cnt_done = ({1'b0, cnt_q} + (CL_HYST_W + 1)'(1)) >= {1'b0, hyst};
  assign cd_left  = cd_denied_q || cd_flt_evt_q;
  assign cd_down  = (cd_cur_q != MODE_ON) && !cd_busy_q && !cd_fault_q;
  assign active   = (st_q != CL_ST_IDLE) && !chg_q;

  always_comb begin : p_fsm
    st_d  = st_q;
    cnt_d = cnt_q;
    if (!cfg_i.enable || err) begin
      st_d  = CL_ST_IDLE;
      cnt_d = '0;
    end else if (chg_q && st_q != CL_ST_IDLE) begin
      // A new cluster domain or member set: the views of this cycle are not yet its own
      st_d  = CL_ST_RUN;
      cnt_d = '0;
    end else if (stale && (st_q == CL_ST_IDLE || st_q == CL_ST_RUN)) begin
      // The new configuration is not judged yet: neither leave IDLE nor start the residency
      // count on it (COUNT and HOLD meet this only after a change of the idle mode alone)
      st_d  = st_q;
      cnt_d = '0;
    end else begin
      unique case (st_q)
        CL_ST_IDLE: st_d = CL_ST_RUN;
        CL_ST_RUN: begin
          if (all_down_q) begin
            st_d  = (hyst == HYST_ONE) ? CL_ST_HOLD : CL_ST_COUNT;
            cnt_d = HYST_ONE;
          end
        end
        CL_ST_COUNT: begin
          if (!all_down_q) begin
            st_d  = CL_ST_RUN;
            cnt_d = '0;
          end else if (cnt_done) begin
            st_d = CL_ST_HOLD;
          end else begin
            cnt_d = cnt_q + HYST_ONE;
          end
        end
        CL_ST_HOLD: begin
          if (any_up_q || cd_left) begin
            st_d  = CL_ST_RUN;
            cnt_d = '0;
          end
        end
        default:    st_d = CL_ST_IDLE;
      endcase
    end
  end

  always_comb begin : p_evt
    evt_d.down    = active && (cd_prev_q == MODE_ON) && (cd_cur_q != MODE_ON);
    evt_d.aborted = active && cd_abort_q;
    evt_d.cfg_err = err && !err_q;
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      st_q         <= CL_ST_IDLE;
      cnt_q        <= '0;
      err_q        <= 1'b0;
      cause_pres_q <= '0;
      evt_q        <= '0;
    end else begin
      st_q         <= st_d;
      cnt_q        <= cnt_d;
      err_q        <= err;
      cause_pres_q <= cause_pres;
      evt_q        <= evt_d;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Outputs
  // ----------------------------------------------------------------------------------------------
  // The hold names the domain of the stage-1 views; in the cycle those views change domain the
  // state is still the old one's, so the hold is dropped there (the state follows to RUN).
  assign hold_o      = (st_q == CL_ST_HOLD) && !chg_q && !mode_bad_q;
  assign hold_mode_o = mode_q;

  always_comb begin : p_hold_dom
    hold_dom_o = '0;
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      hold_dom_o[d] = (32'(dom_q) == d);
    end
  end

  always_comb begin : p_sts
    sts_o                   = '0;
    sts_o.state             = st_q;
    sts_o.members_down      = (st_q != CL_ST_IDLE) && all_down_q;
    sts_o.cluster_down      = (st_q != CL_ST_IDLE) && cd_down;
    sts_o.cfg_err           = err;
    sts_o.cause             = cause_pres;
    sts_o.mdown[NUM_PD-1:0] = mdown_q & mem_q;
  end

  assign evt_o = evt_q;

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  `ARP_ASSERT_EXPR(a_hold_state, !hold_o || (st_q == CL_ST_HOLD), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_hold_mode, !hold_o || (hold_mode_o != MODE_ON), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_hold_dom, !hold_o || `ARP_ONEHOT0(hold_dom_o) && (hold_dom_o != '0),
                   aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_hold_member, !hold_o || ((hold_dom_o & mem_q) == '0), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_leave_idle, (st_q == CL_ST_IDLE) && (st_d != CL_ST_IDLE) |-> cfg_i.enable && !err,
              aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_err_idle, err |=> (st_q == CL_ST_IDLE), aon_clk_i, aon_rst_ni)
  // A deny or fault of the cluster domain's transition, as this unit sees it, ends the hold in
  // the next cycle: the next attempt waits for a new residency count
  `ARP_ASSERT(a_left_run, (st_q == CL_ST_HOLD) && cd_left |=> (st_q != CL_ST_HOLD) && !hold_o,
              aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_off_idle, !cfg_i.enable |=> (st_q == CL_ST_IDLE) && !hold_o, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_cnt_range, (st_q != CL_ST_COUNT) || (cnt_q != '0), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_cnt_clear, (st_q == CL_ST_COUNT) || (cnt_q == '0) || (st_q == CL_ST_HOLD),
                   aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_idle_quiet, (st_q != CL_ST_IDLE) || !(evt_d.down || evt_d.aborted), aon_clk_i,
                   aon_rst_ni)
  `ARP_ASSERT_EXPR(a_views_excl, (mdown_q & mup_q) == '0, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_views_members, ((mdown_q | mup_q) & ~mem_q) == '0, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_err_evt_judged, !evt_d.cfg_err || (!stale && (cause_q != '0)), aon_clk_i,
                   aon_rst_ni)

`ifdef ARP_CHECKERS
  logic stale_q;  // stale in the previous cycle
  logic judged;  // first cycle whose causes are judged after a change of configuration
  logic chk_win_q;  // a CFG_ERR event decided in the cycles of this window so far

  assign judged = stale_q && !stale;

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      stale_q   <= 1'b0;
      chk_win_q <= 1'b0;
    end else begin
      stale_q   <= stale;
      chk_win_q <= stale && (chk_win_q || evt_d.cfg_err);
    end
  end

  // A configuration whose causes, once judged, are all zero raised no CFG_ERR event while it was
  // being judged (the cycles since the change) nor raises one now
  `ARP_ASSERT_EXPR(a_valid_cfg_no_err,
                   !(judged && (cause_q == '0)) || !(evt_d.cfg_err || chk_win_q), aon_clk_i,
                   aon_rst_ni)
`endif
  `ARP_ASSERT_KNOWN(a_known_out, {hold_o, hold_mode_o, hold_dom_o, sts_o, evt_o}, aon_clk_i,
                    aon_rst_ni)

  // ----------------------------------------------------------------------------------------------
  // Cover points: every state transition, a cluster-down entry, an abort
  // ----------------------------------------------------------------------------------------------
  `ARP_COVER(c_idle_run, st_q == CL_ST_IDLE && st_d == CL_ST_RUN, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_run_count, st_q == CL_ST_RUN && st_d == CL_ST_COUNT, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_run_hold, st_q == CL_ST_RUN && st_d == CL_ST_HOLD, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_count_run, st_q == CL_ST_COUNT && st_d == CL_ST_RUN, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_count_hold, st_q == CL_ST_COUNT && st_d == CL_ST_HOLD, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_hold_run_up, st_q == CL_ST_HOLD && st_d == CL_ST_RUN && any_up_q, aon_clk_i,
             aon_rst_ni)
  `ARP_COVER(c_hold_run_deny, st_q == CL_ST_HOLD && st_d == CL_ST_RUN && cd_left && !any_up_q,
             aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_chg_run, st_q != CL_ST_IDLE && st_q != CL_ST_RUN && st_d == CL_ST_RUN && chg_q,
             aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_to_idle_off, st_q != CL_ST_IDLE && st_d == CL_ST_IDLE && !cfg_i.enable, aon_clk_i,
             aon_rst_ni)
  `ARP_COVER(c_to_idle_err, st_q != CL_ST_IDLE && st_d == CL_ST_IDLE && err, aon_clk_i, aon_rst_ni)
  // A change of the configuration while enabled: of each field, from IDLE (the enable written
  // with a new domain), while running, a window ending with a valid and with a bad configuration,
  // and an error held across a rewrite
  `ARP_COVER(c_new_dom_en, cfg_i.enable && (cfg_i.dom != dom_q), aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_new_mem_en, cfg_i.enable && (members != mem_q), aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_new_mode_en, cfg_i.enable && (cfg_i.idle_mode != mode_q), aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_new_cfg_idle, cfg_i.enable && cfg_new_d && (st_q == CL_ST_IDLE) && !err_q,
             aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_new_cfg_run, cfg_i.enable && cfg_new_d && (st_q != CL_ST_IDLE), aon_clk_i,
             aon_rst_ni)
`ifdef ARP_CHECKERS
  `ARP_COVER(c_judged_valid, cfg_i.enable && judged && (cause_q == '0), aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_judged_err, cfg_i.enable && judged && (cause_q != '0), aon_clk_i, aon_rst_ni)
`endif
  `ARP_COVER(c_judge_wait, cfg_i.enable && !err && stale && (st_q == CL_ST_RUN) && all_down_q,
             aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_err_held, cfg_i.enable && stale && err_q && err, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_down_entry, evt_d.down, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_abort, evt_d.aborted, aon_clk_i, aon_rst_ni)

endmodule
