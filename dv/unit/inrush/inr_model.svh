// Reference model of the inrush arbiter: the weights held, the in-use sum, each request's waiting
// time and the round-robin state, and the set of grants the specification allows in a cycle.
// Two points the specification leaves open are kept open here, and a grant is accepted when it
// matches any of the resulting variants:
//  - whether "waited age cycles" counts the first waiting cycle (aged at wait >= age, or at
//    wait >= age + 1);
//  - whether round robin keeps one last-winner pointer for both classes or one per class.
class inr_model;
  int unsigned num_pd;
  bit held[32];
  int unsigned hw[32];  // weight held (sampled at the grant decision)
  int unsigned waitc[32];  // cycles spent eligible without a grant
  int unsigned in_use;
  int last_g;  // last winner, one pointer
  int last_c[2];  // last winner per class (0 normal, 1 latency-critical)

  function new(int unsigned num_pd);
    this.num_pd = num_pd;
    clear();
  endfunction

  function void clear();
    foreach (held[i]) begin
      held[i]  = 0;
      hw[i]    = 0;
      waitc[i] = 0;
    end
    in_use    = 0;
    last_g    = num_pd - 1;
    last_c[0] = num_pd - 1;
    last_c[1] = num_pd - 1;
  endfunction

  // First domain of set s in round-robin order after pointer ptr (-1 if s is empty).
  function int rr_pick(bit [31:0] s, int ptr);
    for (int k = 1; k <= num_pd; k++) begin
      int d = (ptr + k) % num_pd;
      if (s[d]) return d;
    end
    return -1;
  endfunction

  // Winner for one variant: interp_age (0 or 1) and per_class round robin.
  function int winner(bit [31:0] elig, bit [31:0] fits, bit [31:0] crit, int unsigned age,
                      int unsigned interp_age, bit per_class);
    bit          [31:0] aged = '0;
    int unsigned        oldest = 0;
    bit          [31:0] oldest_set = '0;
    bit          [31:0] cands;
    for (int unsigned d = 0; d < num_pd; d++) begin
      if (elig[d] && (waitc[d] >= age + interp_age)) begin
        aged[d] = 1;
        if (waitc[d] > oldest) oldest = waitc[d];
      end
    end
    if (aged != '0) begin
      int w;
      for (int unsigned d = 0; d < num_pd; d++)
      if (aged[d] && waitc[d] == oldest) oldest_set[d] = 1;
      // ties by round robin; with per-class pointers a tie across the classes is not defined
      // by the specification: the latency-critical one is taken first
      if (per_class) begin
        bit [31:0] c1 = oldest_set & crit;
        w = (c1 != '0) ? rr_pick(c1, last_c[1]) : rr_pick(oldest_set, last_c[0]);
      end else begin
        w = rr_pick(oldest_set, last_g);
      end
      return fits[w] ? w : -1;
    end
    cands = elig & fits;
    if ((cands & crit) != '0) return rr_pick(cands & crit, per_class ? last_c[1] : last_g);
    if (cands != '0) return rr_pick(cands, per_class ? last_c[0] : last_g);
    return -1;
  endfunction

  function void grant(int unsigned d, int unsigned w, bit cls);
    held[d] = 1;
    hw[d]   = w;
    in_use += w;
    waitc[d]    = 0;
    last_g      = d;
    last_c[cls] = d;
  endfunction

  function void release_w(int unsigned d);
    in_use -= hw[d];
    held[d] = 0;
    hw[d]   = 0;
  endfunction
endclass
