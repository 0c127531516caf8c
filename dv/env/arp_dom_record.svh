// One observed transition of a power domain, built by the pin monitor from the domain's pins:
// the settled mode it left and reached, the control tuples of every switch step in order, and the
// aon_clk cycle of each ordering event (device entry, clock stop, isolation, save, reset, steps,
// clocks open, restore, reset release, clock exit, isolation off, device exit).
class arp_dom_record;
  int unsigned       d;
  int                from_mode;  // arp_mode_e value
  int                to_mode;  // -1 while open
  bit                uses_on;  // the transition involves ON (dependency rule applies)
  bit                denied;  // a device, bridge or clock deny was seen
  bit                clk_deny;  // a clock deny was seen (idle auto-gated clocks included)
  bit                fault;  // closed by a fault clear
  bit                passed_on;  // the control tuple reached ON inside a transition from below
  longint            t_up_run;  // after passed_on: every clock without idle gating in RUN
  longint            t_open;
  longint            t_close;
  // Control tuples {lgcpwrn, lgcretn, rampwrn, ramretn} after each step
  logic        [3:0] tuples                                                                    [$];
  // Ordering events (aon_clk cycle; -1: not seen)
  longint            t_dev_entry;
  longint            t_dev_quiesced;
  longint            t_clk_stop_req;
  longint            t_clk_stopped;
  longint            t_iso_on;
  longint            t_save_rise;
  longint            t_save_fall;
  longint            t_rst_assert;
  longint            t_first_step;
  longint            t_last_step;
  longint            t_clk_open;
  longint            t_restore_rise;
  longint            t_restore_fall;
  longint            t_rst_release;
  longint            t_clk_run;
  longint            t_iso_off;
  longint            t_dev_exit_req;
  longint            t_dev_exited;
  int unsigned       n_save;
  int unsigned       n_restore;
  // Device slots in the order their entry request, deny and back-out were seen
  int                entry_order                                                               [$];
  longint            entry_t                                                                   [$];
  int                deny_slots                                                                [$];
  int                accepted_slots                                                            [$];
  int                backout_order                                                             [$];
  longint            backout_t                                                                 [$];

  function new(int unsigned d, int from_mode, longint t);
    this.d         = d;
    this.from_mode = from_mode;
    to_mode        = -1;
    uses_on        = (from_mode == 3);
    denied         = 1'b0;
    clk_deny       = 1'b0;
    fault          = 1'b0;
    passed_on      = 1'b0;
    t_up_run       = -1;
    t_open         = t;
    t_close        = -1;
    t_dev_entry    = -1;
    t_dev_quiesced = -1;
    t_clk_stop_req = -1;
    t_clk_stopped  = -1;
    t_iso_on       = -1;
    t_save_rise    = -1;
    t_save_fall    = -1;
    t_rst_assert   = -1;
    t_first_step   = -1;
    t_last_step    = -1;
    t_clk_open     = -1;
    t_restore_rise = -1;
    t_restore_fall = -1;
    t_rst_release  = -1;
    t_clk_run      = -1;
    t_iso_off      = -1;
    t_dev_exit_req = -1;
    t_dev_exited   = -1;
    n_save         = 0;
    n_restore      = 0;
  endfunction

  static function string mode_name(int m);
    case (m)
      0:       return "OFF";
      1:       return "MEM_RET";
      2:       return "FULL_RET";
      3:       return "ON";
      default: return "?";
    endcase
  endfunction

  function string sprint();
    string s;
    s = $sformatf(
        "PD%0d %s->%s [%0d..%0d]%s steps:",
        d,
        mode_name(
            from_mode
        ),
        mode_name(
            to_mode
        ),
        t_open,
        t_close,
        denied ? " DENIED" : ""
    );
    foreach (tuples[i]) s = {s, $sformatf(" %b", tuples[i])};
    return s;
  endfunction
endclass
