// Reference model of the system power-state controller, written from the specification's system
// power-state section ("Controller states" and "Wake condition"): its state after each rising
// edge of aon_clk, given what the controller sampled at that edge. The model's outputs are the
// flops the section names: the system targets, the acknowledge, the status, the partial record,
// the counts, the event pulses and the DVFS requests.
class sys_model;
  typedef enum int {
    S_IDLE,
    S_MOVE,
    S_ENTER,
    S_SLEEP,
    S_EXIT
  } st_e;

  int unsigned        num_pd;
  int unsigned        num_dvfs;
  int unsigned        num_opp;
  int unsigned        num_wake;
  int unsigned        num_cmp;
  int unsigned        num_row;

  st_e                st;
  int unsigned        cur_row;
  int unsigned        tgt_row;
  bit                 hold;
  bit                 ret;  // the move is a return after a partial entry
  bit                 had_drop;  // a domain left this move short of its target
  bit                 ack;
  bit                 served;
  bit           [4:0] cause;
  bit                 act                                                      [  MAX_PD];
  arp_mode_e          tgt                                                      [  MAX_PD];
  bit                 part                                                     [  MAX_PD];
  // The domain was given its target by a load at the last edge: this cycle is its load cycle, in
  // which a drop left by an earlier move is not a leave (the load clears it)
  bit                 ldc                                                      [  MAX_PD];
  int unsigned        sleep_cnt;
  int unsigned        part_cnt;
  arp_sys_evt_t       evt;
  bit                 dvfs_v                                                   [MAX_DVFS];
  bit           [3:0] dvfs_opp                                                 [MAX_DVFS];
  bit                 req_meta;
  bit                 req_sync;

  // What the stimulus reached
  int unsigned        n_sleep;
  int unsigned        n_wake;
  int unsigned        n_reverse;
  int unsigned        n_partial;
  int unsigned        n_back;
  int unsigned        n_moves;
  int unsigned        n_err;
  int unsigned        n_release;

  function new(int unsigned num_pd, int unsigned num_dvfs, int unsigned num_opp,
               int unsigned num_wake, int unsigned num_cmp, int unsigned num_row);
    this.num_pd   = num_pd;
    this.num_dvfs = num_dvfs;
    this.num_opp  = num_opp;
    this.num_wake = num_wake;
    this.num_cmp  = num_cmp;
    this.num_row  = num_row;
    reset();
  endfunction

  function void reset();
    st        = S_IDLE;
    cur_row   = 0;
    tgt_row   = 0;
    hold      = 0;
    ret       = 0;
    had_drop  = 0;
    ack       = 0;
    served    = 0;
    cause     = '0;
    sleep_cnt = 0;
    part_cnt  = 0;
    evt       = '0;
    req_meta  = 0;
    req_sync  = 0;
    foreach (act[d]) begin
      act[d]  = 0;
      ldc[d]  = 0;
      tgt[d]  = MODE_OFF;
      part[d] = 0;
    end
    foreach (dvfs_v[k]) begin
      dvfs_v[k]   = 0;
      dvfs_opp[k] = '0;
    end
  endfunction

  function void step(sys_snap s);
    bit                 req_s;
    bit           [4:0] cause_now;
    bit                 wake_cond;
    bit                 sleep_take;
    bit                 reached     [MAX_PD];
    bit                 leave       [MAX_PD];
    bit                 drop_now    [MAX_PD];
    bit                 any_pending;
    bit                 any_drop;
    bit                 complete;
    bit                 move_drop;
    bit                 load;
    int unsigned        load_row;
    bit                 new_rec;
    bit                 rel_all;
    bit                 cnt_s;
    bit                 cnt_p;
    arp_sys_evt_t       e;
    st_e                st0;

    st0       = st;
    req_s     = req_sync;
    // Wake condition
    cause_now = '0;
    for (int i = 0; i < num_wake; i++) if (s.wake[i] && s.cfg.wake_en[i]) cause_now[0] = 1;
    for (int j = 0; j < num_cmp; j++) if (s.wkup[j] && s.cfg.tmr_en[j]) cause_now[1] = 1;
    if ((s.irq_s && s.cfg.irq_s_en) || (s.irq_ns && s.cfg.irq_ns_en)) cause_now[2] = 1;
    if (!req_s) cause_now[3] = 1;
    wake_cond   = (cause_now != 0);
    sleep_take  = req_s && !served && s.cfg.sleep_en;

    // Domains of the move
    any_pending = 0;
    any_drop    = 0;
    for (int d = 0; d < num_pd; d++) begin
      reached[d] = act[d] && (s.pd_sts[d].cur_mode == tgt[d]) && !s.pd_sts[d].busy &&
          !s.pd_sts[d].fault && (s.pd_sts[d].tgt_mode == tgt[d]);
      leave[d] = act[d] && ((s.drop[d] && !ldc[d]) || s.pd_sts[d].fault || s.emerg[d] || s.frozen);
      drop_now[d] = leave[d] && !reached[d];
      if (act[d] && !reached[d] && !leave[d]) any_pending = 1;
      if (drop_now[d]) any_drop = 1;
    end
    complete  = (st inside {S_MOVE, S_ENTER, S_EXIT}) && !any_pending;
    move_drop = had_drop || any_drop;

    load      = 0;
    load_row  = tgt_row;
    new_rec   = 0;
    rel_all   = 0;
    cnt_s     = 0;
    cnt_p     = 0;
    e         = '0;
    case (st)
      S_IDLE, S_MOVE: begin
        if (sleep_take) begin
          load      = 1;
          load_row  = s.cfg.sleep_row;
          new_rec   = 1;
          hold      = 1;
          ret       = 0;
          cause     = '0;
          st        = S_ENTER;
          e.cmd_err = s.cmd.valid;
        end else if (s.cmd.valid && s.cmd.rel) begin
          rel_all = 1;
          hold    = 0;
          st      = S_IDLE;
          n_release++;
        end else if (s.cmd.valid && (s.cmd.row < num_row)) begin
          load     = 1;
          load_row = s.cmd.row;
          new_rec  = 1;
          hold     = s.cmd.hold;
          ret      = 0;
          st       = S_MOVE;
        end else if (s.cmd.valid) begin
          e.cmd_err = 1;
        end else if (complete) begin
          if (move_drop && s.cfg.partial_back && !ret) begin
            load      = 1;
            load_row  = s.row[tgt_row].wake_row;
            ret       = 1;
            hold      = 0;
            cnt_p     = 1;
            e.partial = 1;
            n_back++;
          end else begin
            rel_all     = !hold;
            cnt_p       = move_drop && !ret;
            e.partial   = move_drop;
            e.move_done = 1;
            cur_row     = tgt_row;
            st          = S_IDLE;
            n_moves++;
          end
        end
      end
      S_ENTER: begin
        e.cmd_err = s.cmd.valid;
        if (wake_cond) begin
          load     = 1;
          load_row = s.row[tgt_row].wake_row;
          ack      = 1;
          cause    = cause_now;
          st       = S_EXIT;
          n_reverse++;
        end else if (complete) begin
          ack       = 1;
          cnt_p     = move_drop;
          e.partial = move_drop;
          if (move_drop && s.cfg.partial_back) begin
            load     = 1;
            load_row = s.row[tgt_row].wake_row;
            cause    = 5'b1_0000;
            st       = S_EXIT;
            n_back++;
          end else begin
            cur_row = tgt_row;
            cnt_s   = 1;
            st      = S_SLEEP;
            n_sleep++;
          end
        end
      end
      S_SLEEP: begin
        e.cmd_err = s.cmd.valid;
        if (wake_cond) begin
          load     = 1;
          load_row = s.row[cur_row].wake_row;
          cause    = cause_now;
          st       = S_EXIT;
        end
      end
      S_EXIT: begin
        e.cmd_err = s.cmd.valid;
        if (complete) begin
          ack         = 0;
          rel_all     = 1;
          hold        = 0;
          cur_row     = tgt_row;
          e.partial   = move_drop;
          e.wake_done = 1;
          st          = S_IDLE;
          n_wake++;
        end
      end
      default: st = S_IDLE;
    endcase
    if (e.partial) n_partial++;
    if (e.cmd_err) n_err++;

    // The request is served once; low outside a handshake (judged on the state before this edge)
    // makes it takeable again
    if (sleep_take) served = 1;
    else if (!req_s && (st0 == S_IDLE || st0 == S_MOVE)) served = 0;

    // System targets and the partial record
    for (int d = 0; d < num_pd; d++) begin
      if (leave[d]) act[d] = 0;
      if (rel_all) act[d] = 0;
      ldc[d] = load && s.row[load_row].mask[d];
      if (load) begin
        act[d] = s.row[load_row].mask[d];
        tgt[d] = s.row[load_row].mode[d];
      end
      if (new_rec) part[d] = 0;
      if (drop_now[d]) part[d] = 1;
    end
    for (int k = 0; k < num_dvfs; k++) begin
      dvfs_v[k] = load && s.row[load_row].dvfs_mask[k] && (s.row[load_row].opp[k] < num_opp);
      if (load) dvfs_opp[k] = s.row[load_row].opp[k];
    end
    if (cnt_s && sleep_cnt < 16'hFFFF) sleep_cnt++;
    if (cnt_p && part_cnt < 16'hFFFF) part_cnt++;
    evt      = e;
    tgt_row  = load ? load_row : tgt_row;
    had_drop = load ? 0 : move_drop;
    // Synchronizer of the sleep request: two flops
    req_sync = req_meta;
    req_meta = s.sleep_req;
  endfunction

endclass
