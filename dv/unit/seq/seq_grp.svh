// One group of expected events: its events may come in any order; groups come in list order.
// same_cycle: every event of the group in one cycle. may_share: the group may start in the
// cycle of the previous group's last event.
class seq_grp;
  seq_exp_t evs[$];
  bit same_cycle = 0;
  bit may_share = 0;
  bit no_bound = 0;  // no latency bound (the FAULT group comes after the timeout)
  string what;  // description for messages
  int step = -1;  // step index (delay index) of a switch-step group

  function new(string what);
    this.what = what;
  endfunction

  function void add(seq_ev_e kind, int unsigned val, int dly = -1, seq_wait_e wkind = W_NONE,
                    int unsigned warg = 0, int unsigned mask = 32'hFFFF_FFFF);
    seq_exp_t e;
    e.kind   = kind;
    e.val    = val;
    e.mask   = mask;
    e.dly    = dly;
    e.wkind  = wkind;
    e.warg   = warg;
    e.w2kind = W_NONE;
    e.w2arg  = 0;
    evs.push_back(e);
  endfunction

  // A second wait of the last event added.
  function void add_wait2(seq_wait_e wkind, int unsigned warg);
    evs[$].w2kind = wkind;
    evs[$].w2arg  = warg;
  endfunction

  function bit has_wait(seq_wait_e wkind, int unsigned warg);
    foreach (evs[i]) if (evs[i].wkind == wkind && evs[i].warg == warg) return 1;
    return 0;
  endfunction
endclass
