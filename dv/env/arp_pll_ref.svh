// Reference model of the PLL manager (specification: PLL manager), one state per PLL. It follows
// the states of the specification from the software requests (PLL_CTRL writes), the DVFS relock
// requests announced by the DVFS reference model, the timing register and the pins (enable,
// setting, lock), and checks at the pins: the enable rises only after the minimum off time with
// the expected setting, falls only for a lock timeout, a lock loss, a relock or a disable, the
// retries and ERROR, the lock-loss filter; in the off time the enable rises only once the lock of
// the previous enable has fallen, and a lock still high lock_timeout cycles after the off time
// started fails the attempt (a retry, the off time again, or ERROR), with no pin activity. It
// predicts PLL_STATUS in settled states, PLL_EVT and the lock-loss count. A clock monitor's fault
// taken as a lock loss is announced by the clock monitor model (mon_loss). Times are aon_clk
// cycles; the 2-flop lock synchronizer is allowed for.
class arp_pll_ref;
  // Event bit positions (specification: registers of the range)
  localparam int unsigned E_PLL_EVT_LOCKED_LSB = 0;
  localparam int unsigned E_PLL_EVT_LOSS_LSB = 8;
  localparam int unsigned E_PLL_EVT_ERR_LSB = 16;
  typedef enum int {
    P_OFF      = 0,
    P_FB_ENTER = 1,
    P_OFF_WAIT = 2,
    P_LOCKWAIT = 3,
    P_FB_EXIT  = 4,
    P_LOCKED   = 5,
    P_ERROR    = 6
  } st_e;

  localparam int unsigned SYNC_SLACK = 6;  // lock synchronizer and state machine latency

  arp_pdt_regs regs;
  string tag;
  st_e st[NUM_PLL];
  logic [7:0] cfg_use[NUM_PLL];  // setting in use: on the pins for the current attempt or stored
  logic [7:0] cfg_next[NUM_PLL];  // setting of the next attempt
  int unsigned retry[NUM_PLL];  // retries made in this attempt
  longint t_state[NUM_PLL];
  longint t_en_rise[NUM_PLL];
  longint t_cfg_chg[NUM_PLL];
  int unsigned lock_low_run[NUM_PLL];
  longint t_off[NUM_PLL];  // start of the off time of OFF_WAIT (the lock timeout counts from it)
  bit lock_hi_off[NUM_PLL];  // the lock has been high at every sample since t_off
  longint t_lock_fall[NUM_PLL];  // last fall of the lock pin
  logic lock_q[NUM_PLL];  // lock pin of the previous sample
  bit loss_seen[NUM_PLL];  // a loss was detected: the enable must fall (relock)
  bit sw_pend[NUM_PLL];
  bit sw_en[NUM_PLL];
  logic [7:0] sw_cfg[NUM_PLL];
  bit dvfs_pend[NUM_PLL];
  logic [7:0] dvfs_cfg[NUM_PLL];
  bit dvfs_done[NUM_PLL];  // the last DVFS relock request ended (ok or not)
  bit dvfs_ok[NUM_PLL];
  int unsigned loss_cnt[NUM_PLL];
  int unsigned n_attempt[NUM_PLL];  // enable rising edges since reset
  int unsigned n_loss[NUM_PLL];
  int unsigned n_err[NUM_PLL];
  int unsigned n_locked[NUM_PLL];
  logic en_q[NUM_PLL];
  logic [7:0] cfg_q[NUM_PLL];
  logic [31:0] evt;  // PLL_EVT bits set by the hardware and not yet cleared
  bit irq;  // IRQ_PLL expected set
  int unsigned n_irq;  // events that set IRQ_PLL since reset
  longint now;
  int unsigned n_errors;
  longint fb_limit;  // cycles allowed for the clocks to reach the reference clock

  function new(arp_pdt_regs regs);
    this.regs = regs;
    tag       = "PLL REF";
    fb_limit  = 20000;
    reset();
  endfunction

  function void reset();
    for (int p = 0; p < NUM_PLL; p++) begin
      st[p]           = P_OFF;
      cfg_use[p]      = 8'h00;
      cfg_next[p]     = 8'h00;
      retry[p]        = 0;
      t_state[p]      = 0;
      t_en_rise[p]    = 0;
      t_cfg_chg[p]    = 0;
      lock_low_run[p] = 0;
      t_off[p]        = 0;
      lock_hi_off[p]  = 1'b0;
      lock_q[p]       = 1'b0;
      t_lock_fall[p]  = -1000;
      loss_seen[p]    = 1'b0;
      sw_pend[p]      = 1'b0;
      sw_en[p]        = 1'b0;
      sw_cfg[p]       = 8'h00;
      dvfs_pend[p]    = 1'b0;
      dvfs_cfg[p]     = 8'h00;
      dvfs_done[p]    = 1'b0;
      dvfs_ok[p]      = 1'b0;
      loss_cnt[p]     = 0;
      n_attempt[p]    = 0;
      n_loss[p]       = 0;
      n_err[p]        = 0;
      n_locked[p]     = 0;
      en_q[p]         = 1'b0;
      cfg_q[p]        = 8'h00;
    end
    evt      = '0;
    irq      = 1'b0;
    n_irq    = 0;
    now      = 0;
    n_errors = 0;
  endfunction

  function void err(int unsigned p, string msg);
    n_errors++;
    $error("%s: PLL %0d (%s): %s", tag, p, st_name(st[p]), msg);
  endfunction

  static function string st_name(st_e s);
    return s.name();
  endfunction

  // ---- Configuration (PLL_TIMING, from the register model) --------------------------------
  function int unsigned lock_timeout();
    return regs.get_rw(regs.pll_glb_addr(arp_pdt_regs::PLL_TIMING)) [15:0];
  endfunction

  function int unsigned min_off();
    int unsigned v;
    v = regs.get_rw(regs.pll_glb_addr(arp_pdt_regs::PLL_TIMING)) [23:16];
    return (v == 0) ? 1 : v;
  endfunction

  function int unsigned retries();
    return regs.get_rw(regs.pll_glb_addr(arp_pdt_regs::PLL_TIMING)) [27:24];
  endfunction

  function int unsigned loss_filter();
    int unsigned v;
    v = regs.get_rw(regs.pll_glb_addr(arp_pdt_regs::PLL_TIMING)) [31:28];
    return (v == 0) ? 1 : v;
  endfunction

  // ---- Requests -----------------------------------------------------------------------------
  // A PLL_CTRL write (the test calls this when the write completes on APB)
  function void sw_write(int unsigned p, bit enable, logic [7:0] cfg);
    sw_pend[p] = 1'b1;
    sw_en[p]   = enable;
    sw_cfg[p]  = cfg;
    // Disable while the PLL is being started: OFF at once (clocks already on the reference)
    if (!enable && (st[p] == P_OFF_WAIT || st[p] == P_LOCKWAIT)) begin
      sw_pend[p] = 1'b0;
      enter(p, P_OFF);
    end
  endfunction

  // A relock request of the DVFS controller of the PLL's DVFS domain
  function void dvfs_request(int unsigned p, logic [7:0] cfg);
    dvfs_pend[p] = 1'b1;
    dvfs_cfg[p]  = cfg;
    dvfs_done[p] = 1'b0;
  endfunction

  // A clock monitor's fault taken by the PLL manager as a lock loss (specification: clock
  // frequency monitors, interaction with the PLL manager): the clock monitor model calls this in
  // the cycle the fault pulse reaches a PLL that is LOCKED. The same transition as a filtered
  // lock loss: event loss, the loss count plus one, fallback and relock at the setting in use;
  // one loss with a lock loss already taken.
  function void mon_loss(int unsigned p);
    if (st[p] != P_LOCKED) begin
      err(p, "a clock monitor fault taken as a lock loss while the model is not LOCKED");
      return;
    end
    if (loss_seen[p]) return;
    loss_seen[p] = 1'b1;
    n_loss[p]++;
    if (loss_cnt[p] < 255) loss_cnt[p]++;
    set_evt(E_PLL_EVT_LOSS_LSB + p);
    t_state[p] = now;
  endfunction

  function void clear_evt(logic [31:0] w1c);
    evt = evt & ~w1c;
  endfunction

  function void set_evt(int unsigned b);
    evt[b] = 1'b1;
    irq    = 1'b1;
    n_irq++;
  endfunction

  function void enter(int unsigned p, st_e s);
    st[p]      = s;
    t_state[p] = now;
    if (s == P_OFF_WAIT) begin
      lock_low_run[p] = 0;
      t_off[p]        = now;
      lock_hi_off[p]  = 1'b1;
    end
  endfunction

  // The attempt of PLL p failed (lock timeout): a retry, or ERROR with a DVFS relock answered with
  // ok low
  function void attempt_failed(int unsigned p, st_e retry_st);
    if (retry[p] < retries()) begin
      retry[p]++;
      enter(p, retry_st);
    end else begin
      n_err[p]++;
      set_evt(E_PLL_EVT_ERR_LSB + p);
      enter(p, P_ERROR);
      if (dvfs_pend[p]) begin
        dvfs_pend[p] = 1'b0;
        dvfs_done[p] = 1'b1;
        dvfs_ok[p]   = 1'b0;
      end
    end
  endfunction

  // The pending requests taken in a state that takes requests (OFF, LOCKED, ERROR).
  function void take_requests(int unsigned p, logic en);
    if (dvfs_pend[p]) begin
      if (st[p] == P_OFF || st[p] == P_ERROR) begin
        // Stored for the next enable and driven on the pins (the setting in use); acknowledged
        // with ok high (OFF) or low (ERROR)
        dvfs_pend[p] = 1'b0;
        dvfs_done[p] = 1'b1;
        dvfs_ok[p]   = (st[p] == P_OFF);
        cfg_next[p]  = dvfs_cfg[p];
        cfg_use[p]   = dvfs_cfg[p];
      end else if (st[p] == P_LOCKED && dvfs_cfg[p] == cfg_use[p]) begin
        dvfs_pend[p] = 1'b0;
        dvfs_done[p] = 1'b1;
        dvfs_ok[p]   = 1'b1;
      end
    end
    if (sw_pend[p] && !dvfs_pend[p]) begin
      if (st[p] == P_OFF || st[p] == P_ERROR) begin
        sw_pend[p] = 1'b0;
        if (sw_en[p]) begin
          cfg_next[p] = sw_cfg[p];
          retry[p]    = 0;
          enter(p, P_OFF_WAIT);
        end else enter(p, P_OFF);
      end else if (st[p] == P_LOCKED && sw_en[p] && sw_cfg[p] == cfg_use[p]) begin
        sw_pend[p] = 1'b0;  // the setting in use: completed at once
      end
    end
  endfunction

  // ---- Per-cycle observation of the pins ----------------------------------------------------
  function void tick(longint t, logic [NUM_PLL-1:0] en, logic [NUM_PLL-1:0][7:0] cfg,
                     logic [NUM_PLL-1:0] lock);
    now = t;
    for (int p = 0; p < NUM_PLL; p++) begin
      bit rise;
      bit fall;
      rise = en[p] === 1'b1 && en_q[p] !== 1'b1;
      fall = en[p] !== 1'b1 && en_q[p] === 1'b1;
      if (cfg[p] !== cfg_q[p]) t_cfg_chg[p] = now;
      if (lock[p] !== 1'b1 && lock_q[p] === 1'b1) t_lock_fall[p] = now;
      take_requests(p, en[p]);
      case (st[p])
        P_OFF, P_ERROR: begin
          if (rise) err(p, "pll_en_o rose without a software enable");
        end
        P_OFF_WAIT: begin
          if (lock[p] !== 1'b1) lock_hi_off[p] = 1'b0;
          if (rise && lock_q[p] === 1'b1) begin
            err(p, "enable rose while the lock of the previous enable was still high");
          end
          if (rise) begin
            if (cfg[p] !== cfg_next[p]) begin
              err(p, $sformatf("enabled with setting 0x%02h, expected 0x%02h", cfg[p], cfg_next[p]
                  ));
            end
            if (now - t_cfg_chg[p] < min_off() || now - t_state[p] < min_off()) begin
              err(p, $sformatf(
                  "enable rose %0d cycles after the setting and %0d after %s, %s %0d",
                  now - t_cfg_chg[p],
                  now - t_state[p],
                  "the request",
                  "minimum off time",
                  min_off()
                  ));
            end
            cfg_use[p]      = cfg[p];
            t_en_rise[p]    = now;
            lock_low_run[p] = 0;
            n_attempt[p]++;
            enter(p, P_LOCKWAIT);
          end else if (lock_hi_off[p]) begin
            // The lock of the previous enable has not fallen: the enable waits; the attempt
            // fails lock_timeout (non-zero) cycles after the off time started (the design counts
            // from its own start, a few cycles from the model's), and the setting of the attempt
            // stays in use
            if (lock_timeout() != 0 && now - t_off[p] >= lock_timeout() + SYNC_SLACK) begin
              longint t_next;
              t_next     = t_off[p] + lock_timeout() + 1;
              cfg_use[p] = cfg_next[p];
              attempt_failed(p, P_OFF_WAIT);
              if (st[p] == P_OFF_WAIT) t_off[p] = t_next;
            end
          end else if (now - t_state[p] > min_off() + 3 * SYNC_SLACK &&
                       now - t_lock_fall[p] > 3 * SYNC_SLACK) begin
            err(p, $sformatf(
                "pll_en_o still low %0d cycles after the attempt started", now - t_state[p]));
            t_state[p] = now;
          end
        end
        P_LOCKWAIT: begin
          if (lock[p] === 1'b1) begin
            n_locked[p]++;
            set_evt(E_PLL_EVT_LOCKED_LSB + p);
            enter(p, P_LOCKED);
            // A relock for DVFS ends in LOCKED at its setting
            if (dvfs_pend[p] && cfg_use[p] == dvfs_cfg[p]) begin
              dvfs_pend[p] = 1'b0;
              dvfs_done[p] = 1'b1;
              dvfs_ok[p]   = 1'b1;
            end
          end else if (fall) begin
            longint el;
            el = now - t_en_rise[p];
            if (lock_timeout() == 0) err(p, "enable fell in the lock wait with no lock timeout");
            else if (el < lock_timeout() || el > lock_timeout() + SYNC_SLACK) begin
              err(p, $sformatf("lock timeout after %0d cycles, expected %0d", el, lock_timeout()));
            end
            attempt_failed(p, P_OFF_WAIT);
          end else if (lock_timeout() != 0 &&
                       now - t_en_rise[p] > lock_timeout() + SYNC_SLACK) begin
            err(p, $sformatf(
                "no lock and no timeout %0d cycles after the enable", now - t_en_rise[p]));
            t_en_rise[p] = now;
          end
        end
        P_LOCKED: begin
          if (lock[p] !== 1'b1) begin
            lock_low_run[p]++;
            if (lock_low_run[p] == loss_filter() && !loss_seen[p]) begin
              loss_seen[p] = 1'b1;
              n_loss[p]++;
              if (loss_cnt[p] < 255) loss_cnt[p]++;
              set_evt(E_PLL_EVT_LOSS_LSB + p);
              t_state[p] = now;
            end
          end else lock_low_run[p] = 0;
          if (fall) begin
            // Every path that lowers the enable from LOCKED has a cause
            if (loss_seen[p]) cfg_next[p] = cfg_use[p];
            else if (dvfs_pend[p]) cfg_next[p] = dvfs_cfg[p];
            else if (sw_pend[p] && sw_en[p]) cfg_next[p] = sw_cfg[p];
            else if (!(sw_pend[p] && !sw_en[p])) err(p, "pll_en_o fell with no loss or request");
            loss_seen[p] = 1'b0;
            retry[p]     = 0;
            if (sw_pend[p] && !sw_en[p] && !dvfs_pend[p]) begin
              sw_pend[p] = 1'b0;
              enter(p, P_OFF);
            end else begin
              // A DVFS request stays pending until LOCKED or ERROR; a software one is taken
              if (!dvfs_pend[p]) sw_pend[p] = 1'b0;
              enter(p, P_OFF_WAIT);
            end
          end else if (loss_seen[p] && now - t_state[p] > fb_limit) begin
            err(p, $sformatf("lock lost but the enable still high after %0d cycles", fb_limit));
            t_state[p] = now;
          end
        end
        default: ;
      endcase
      en_q[p]   = en[p];
      cfg_q[p]  = cfg[p];
      lock_q[p] = lock[p];
    end
  endfunction

  // ---- Predicted registers ------------------------------------------------------------------
  // The state is settled (no request pending, no pin activity expected).
  function bit settled(int unsigned p);
    return (st[p] == P_OFF || st[p] == P_LOCKED || st[p] == P_ERROR) && !sw_pend[p] &&
        !dvfs_pend[p] && !loss_seen[p] && now - t_state[p] > 40;
  endfunction

  // PLL_STATUS of a settled PLL: value and compared bits
  function void status(int unsigned p, logic lock_pin, output logic [31:0] v,
                       output logic [31:0] m);
    v        = '0;
    m        = 32'h007F_FFFF;
    v[2:0]   = 3'(st[p]);
    v[3]     = lock_pin;
    v[4]     = (st[p] != P_LOCKED);
    v[5]     = (st[p] == P_ERROR);
    v[6]     = 1'b0;
    v[14:7]  = cfg_use[p];
    v[22:15] = 8'(loss_cnt[p]);
  endfunction

  function void clear_loss_cnt(int unsigned p);
    loss_cnt[p] = 0;
  endfunction
endclass
