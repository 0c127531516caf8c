// Clock monitor of one clock generator's outputs.
// clk_free_o: every high and low phase is checked against the divider model.
// - STEADY (setting s, N): high == hi(s, N), low == lo(s, N).
// - CHANGING from (a, M) to (b, N): every phase >= the shorter of short_phase(a, M) and
//   short_phase(b, N); for a ratio change on the same source every high phase is an old or a
//   new high phase and every low phase an old or a new low phase (the ratio changes at a period
//   boundary). A change becomes STEADY at the first rising edge after the test saw cfg_ready
//   return (the period in flight then may still be the old one). While a test has a source
//   stopped in a change (stop_span), a phase may hold for as long as the source is stopped or
//   end at a forced release, so only the lower bound applies.
// - UNKNOWN (after reset, before the first change): every phase >= the shortest source phase.
//   The setting after power-on reset is the reset value (source 0 at ratio 1, the setting the aon
//   side and the clock controller assume), so the first change is checked from that setting,
//   also when source 0 has not run since reset.
// - Strict (set by the forced-release sweep, every source running): during a change every phase
//   is also a whole phase, high or low as it is, of the old or the new ratio on the old or the
//   new source, except, for a source change, one phase that spans the mux's gap, which must lie
//   between the lower bound and span_bound (the longer setting's longest phase plus the mux's
//   switch time). With the lower bound and the steady check this holds every phase between the
//   shorter and the longer phase of the two settings, a whole number of source cycles, and so
//   the clock never stops for longer than the longer setting's phase.
// clk_o: every high phase of clk_o is a whole high phase of clk_free_o (the gate cuts no pulse).
// Gate: with the close condition (gate_arm high and QACCEPTn low, both driven by the test) held,
// no rising edge of clk_o later than close_bound after the condition began; with the open
// condition held for open_bound and for 6 clk_free_o rising edges, every clk_free_o pulse appears
// on clk_o.
class tb_cg_mon;
  typedef enum int {
    UNKNOWN,
    CHANGING,
    STEADY
  } state_e;

  string           name;
  virtual tb_cg_if vif;
  tb_cg_div_model  model;
  state_e          state;
  int              src_new;
  int unsigned     ratio_new;
  int              src_old;
  int unsigned     ratio_old;
  bit              old_known;
  bit              pending_steady;
  bit              stop_span;  // a source is stopped during the change: lower bound only
  longint          tol;
  longint          t_free_rise;
  longint          t_free_fall;
  longint          t_o_rise;
  longint          n_free_rise;
  longint          n_o_rise;
  longint          n_phase;
  // gate model
  bit              close_cond;
  longint          t_cond;  // time the close or open condition began
  // The gate's enable and its synchronizers run on the mux output and load only at an edge
  // after which clk_free_o is low (the clock generator microarchitecture, "Clock of every
  // flop"): the open condition counts as settled only after OpenEdges clk_free_o rising edges
  // (each a mux output edge too) as well as open_bound, which matters after reset when the
  // source has not run (a source stopped since power-on reset)
  localparam int OpenEdges = 6;
  longint t_cond_seen;
  int     n_rise_the_cond;  // clk_free_o rising edges after t_cond
  longint close_bound;
  longint open_bound;
  longint last_o_rise_after_close;
  bit     trace;  // +trace: print every phase
  // Strict mode (see the header) and its figures, cleared by clear_figures
  bit     strict;
  int     n_span;  // phases of the current change that span a switch
  longint n_viol;  // phases that broke a check
  longint min_len;  // shortest and longest phase seen
  longint max_len;
  real    min_rel;  // shortest phase of a change over the shorter phase of its two settings
  int     viol_print;  // failures printed in full per clear_figures; the rest are counted

  function new(string name, virtual tb_cg_if vif, tb_cg_div_model model);
    this.name               = name;
    this.vif                = vif;
    this.model              = model;
    state                   = UNKNOWN;
    src_new                 = 0;
    ratio_new               = 1;
    src_old                 = 0;
    ratio_old               = 1;
    old_known               = 1'b0;
    pending_steady          = 1'b0;
    stop_span               = 1'b0;
    tol                     = 1;
    t_free_rise             = -1;
    t_free_fall             = -1;
    t_o_rise                = -1;
    n_free_rise             = 0;
    n_o_rise                = 0;
    n_phase                 = 0;
    close_cond              = 1'b0;
    t_cond                  = 0;
    t_cond_seen             = 0;
    n_rise_the_cond         = 0;
    close_bound             = 0;
    open_bound              = 0;
    last_o_rise_after_close = -1;
    trace                   = $test$plusargs("trace");
    strict                  = 1'b0;
    n_span                  = 0;
    viol_print              = 1000000;
    clear_figures();
  endfunction

  function void clear_figures();
    n_viol  = 0;
    min_len = -1;
    max_len = 0;
    min_rel = -1.0;
  endfunction

  // A failed phase check: reported in full up to viol_print times since clear_figures, then only
  // counted (the test still fails: the error count grows)
  function void phase_fail(string msg);
    n_viol++;
    if (n_viol <= viol_print) check_fail(msg);
    else err_count++;
  endfunction

  // The phase is a whole phase (high or low as given) of the old or the new ratio on the old or
  // the new source.
  function bit whole_phase(bit was_high, longint len);
    int          ss[2];
    int unsigned rr[2];
    ss = '{src_old, src_new};
    rr = '{ratio_old, ratio_new};
    foreach (ss[i]) begin
      foreach (rr[j]) begin
        if (was_high && near(len, model.hi(ss[i], rr[j]))) return 1'b1;
        if (!was_high && near(len, model.lo(ss[i], rr[j]))) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Longest phase that spans a switch's gap: the longer phase of either ratio on the slower of
  // the two sources, plus the mux's gap (the old enable falls after up to three rising edges of
  // the old source and a falling one, the new one rises after up to three rising edges of the new
  // source and a falling one, counted from there; one more cycle of each for the select's
  // arrival), the gap replacing at least one counted cycle.
  function longint span_bound();
    longint l;
    longint p;
    l = model.lo(src_old, ratio_old);
    if (model.lo(src_new, ratio_new) > l) l = model.lo(src_new, ratio_new);
    if (model.lo(src_old, ratio_new) > l) l = model.lo(src_old, ratio_new);
    if (model.lo(src_new, ratio_old) > l) l = model.lo(src_new, ratio_old);
    p = model.src[src_old].period_ps() + model.src[src_new].period_ps();
    return l + 5 * p;
  endfunction

  function void check_strict(bit was_high, longint len);
    if (whole_phase(was_high, len)) return;
    if (src_old != src_new && n_span == 0 && len <= span_bound() + tol) begin
      n_span++;
      return;
    end
    phase_fail($sformatf(
               {
                 "%s: clk_free_o %s phase %0d ps during a change from %s to %s is no whole ",
                 "phase of either ratio on either source%s"
               },
               name,
               was_high ? "high" : "low",
               len,
               setting_str(
                   src_old, ratio_old
               ),
               setting_str(
                   src_new, ratio_new
               ),
               (src_old == src_new) ? "" : (n_span != 0) ? " (a second phase spanning the switch)" :
                   $sformatf(
                   " (longer than a switch allows, %0d ps)", span_bound()
               )
               ));
  endfunction

  function bit near(longint a, longint b);
    return (a >= b - tol) && (a <= b + tol);
  endfunction

  // A change was accepted at the aon side.
  function void begin_change(int s, int unsigned ratio);
    // From reset the old setting is the reset value (src_old and ratio_old hold it)
    old_known      = (state == STEADY) || (state == UNKNOWN);
    src_old        = src_new;
    ratio_old      = ratio_new;
    src_new        = s;
    ratio_new      = ratio;
    state          = CHANGING;
    pending_steady = 1'b0;
    n_span         = 0;
  endfunction

  function string setting_str(int s, int unsigned r);
    return $sformatf("source %0d ratio %0d (high %0d, low %0d ps)", s, r, model.hi(s, r),
                     model.lo(s, r));
  endfunction

  function void check_free_phase(bit was_high, longint len);
    longint bound;
    if (trace)
      $display(
          "%s: [%0d ps] clk_free_o %s %0d ps (%s)",
          name,
          now_ps(),
          was_high ? "high" : "low",
          len,
          state.name()
      );
    n_phase++;
    n_checked++;
    if (min_len < 0 || len < min_len) min_len = len;
    if (len > max_len) max_len = len;
    if (len <= 0) begin
      phase_fail($sformatf("%s: zero-width pulse on clk_free_o", name));
      return;
    end
    case (state)
      STEADY: begin
        if (was_high && !near(len, model.hi(src_new, ratio_new)))
          phase_fail($sformatf(
                     "%s: clk_free_o high phase %0d ps, expected %s",
                     name,
                     len,
                     setting_str(
                         src_new, ratio_new
                     )
                     ));
        if (!was_high && !near(len, model.lo(src_new, ratio_new)))
          phase_fail($sformatf(
                     "%s: clk_free_o low phase %0d ps, expected %s",
                     name,
                     len,
                     setting_str(
                         src_new, ratio_new
                     )
                     ));
      end
      CHANGING: begin
        bound = model.short_phase(src_new, ratio_new);
        if (!old_known) begin
          if (model.min_any() < bound) bound = model.min_any();
        end else if (model.short_phase(src_old, ratio_old) < bound) begin
          bound = model.short_phase(src_old, ratio_old);
        end
        if (min_rel < 0.0 || real'(len) / real'(bound) < min_rel)
          min_rel = real'(len) / real'(bound);
        if (len < bound - tol)
          phase_fail($sformatf(
                     {
                       "%s: clk_free_o %s phase %0d ps during a ",
                       "change from %s to %s, shorter than %0d ps"
                     },
                     name,
                     was_high ? "high" : "low",
                     len,
                     setting_str(
                         src_old, ratio_old
                     ),
                     setting_str(
                         src_new, ratio_new
                     ),
                     bound
                     ));
        if (strict && old_known && !stop_span) check_strict(was_high, len);
        if (old_known && src_old == src_new && !stop_span) begin
          if (was_high && !near(
                  len, model.hi(src_new, ratio_new)
              ) && !near(
                  len, model.hi(src_old, ratio_old)
              ))
            phase_fail($sformatf(
                       {
                         "%s: clk_free_o high phase %0d ps during a ratio change %0d ",
                         "-> %0d on source %0d is neither an old nor a new high phase"
                       },
                       name,
                       len,
                       ratio_old,
                       ratio_new,
                       src_new
                       ));
          if (!was_high && !near(
                  len, model.lo(src_new, ratio_new)
              ) && !near(
                  len, model.lo(src_old, ratio_old)
              ))
            phase_fail($sformatf(
                       {
                         "%s: clk_free_o low phase %0d ps during a ratio change %0d ",
                         "-> %0d on source %0d is neither an old nor a new low phase"
                       },
                       name,
                       len,
                       ratio_old,
                       ratio_new,
                       src_new
                       ));
        end
      end
      default: begin
        if (len < model.min_any() - tol)
          phase_fail($sformatf(
                     {
                       "%s: clk_free_o %s phase %0d ps before the ",
                       "first change, shorter than any source phase"
                     },
                     name,
                     was_high ? "high" : "low",
                     len
                     ));
      end
    endcase
  endfunction

  task free_mon();
    longint t;
    forever begin
      @(vif.clk_free);
      t = now_ps();
      if (!vif.aon_rst_n) begin
        t_free_rise = -1;
        t_free_fall = -1;
      end else if ($isunknown(vif.clk_free)) begin
        if (t_free_rise >= 0) check_fail($sformatf("%s: clk_free_o unknown", name));
      end else if (vif.clk_free) begin
        if (t_free_fall >= 0) check_free_phase(1'b0, t - t_free_fall);
        if (pending_steady && state == CHANGING) begin
          state          = STEADY;
          pending_steady = 1'b0;
        end
        t_free_rise = t;
        n_free_rise++;
        if (t_cond != t_cond_seen) begin
          t_cond_seen     = t_cond;
          n_rise_the_cond = 0;
        end
        if (t > t_cond) n_rise_the_cond++;
      end else begin
        if (t_free_rise >= 0) check_free_phase(1'b1, t - t_free_rise);
        // with the gate settled open, this clk_free_o pulse must have passed to clk_o
        if (t_free_rise >= 0 && !close_cond && t_free_rise > t_cond + open_bound &&
            n_rise_the_cond > OpenEdges && t_cond == t_cond_seen && t_o_rise != t_free_rise)
          check_fail($sformatf(
                     "%s: clk_free_o pulse at %0d ps missing on clk_o with the gate open",
                     name,
                     t_free_rise
                     ));
        t_free_fall = t;
      end
    end
  endtask

  task o_mon();
    longint t;
    forever begin
      @(vif.clk_o);
      t = now_ps();
      if (!vif.aon_rst_n) begin
        t_o_rise = -1;
      end else if ($isunknown(vif.clk_o)) begin
        if (t_free_rise >= 0) check_fail($sformatf("%s: clk_o unknown", name));
      end else if (vif.clk_o) begin
        if (vif.clk_free !== 1'b1)
          check_fail($sformatf("%s: clk_o rose with clk_free_o low", name));
        if (close_cond) begin
          last_o_rise_after_close = t;
          if (t > t_cond + close_bound + tol)
            check_fail($sformatf(
                       {
                         "%s: clk_o rising edge %0d ps after QACCEPTn ",
                         "fell with gate_arm high (bound %0d ps)"
                       },
                       name,
                       t - t_cond,
                       close_bound
                       ));
        end
        t_o_rise = t;
        n_o_rise++;
      end else begin
        if (vif.clk_free !== 1'b0)
          check_fail($sformatf("%s: clk_o fell while clk_free_o high (gate cut a pulse)", name));
        else if (t_o_rise >= 0 && t_o_rise != t_free_rise)
          check_fail($sformatf(
                     "%s: clk_o high phase %0d ps is not the whole clk_free_o high phase (%0d ps)",
                     name,
                     t - t_o_rise,
                     t - t_free_rise
                     ));
      end
    end
  endtask

  function void start();
    fork
      free_mon();
      o_mon();
    join_none
  endfunction

endclass
