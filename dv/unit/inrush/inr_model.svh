// Reference model of the inrush arbiter: the weights held (up to two grants per domain, released
// oldest first), the in-use sum, each request's waiting time and the round-robin state, and the
// set of grants the specification allows in a cycle. A request is a first request when the
// domain holds nothing after this cycle's release, a second one when it holds one: only first
// requests are aged; second requests are candidates only when no first request waits.
// Two points the specification leaves open are kept open here, and a grant is accepted when it
// matches any of the resulting variants:
//  - whether "waited age cycles" counts the first waiting cycle (aged at wait >= age, or at
//    wait >= age + 1);
//  - whether round robin keeps one last-winner pointer for both classes or one per class.
class inr_model;
  int unsigned num_pd;
  int unsigned held[32];  // grants held
  int unsigned hw[32][$];  // weights held, oldest first (sampled at the grant decision)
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
      held[i] = 0;
      hw[i].delete();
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

  // Winner for one variant: interp_age (0 or 1) and per_class round robin. elig: waiting
  // requests; second: those of them that are second requests.
  function int winner(bit [31:0] elig, bit [31:0] second, bit [31:0] fits, bit [31:0] crit,
                      int unsigned age, int unsigned interp_age, bit per_class);
    bit          [31:0] aged = '0;
    int unsigned        oldest = 0;
    bit          [31:0] oldest_set = '0;
    bit          [31:0] cands;
    bit          [31:0] first;
    first = elig & ~second;
    for (int unsigned d = 0; d < num_pd; d++) begin
      if (first[d] && (waitc[d] >= age + interp_age)) begin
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
    // second requests only when no first request waits at all
    cands = (first != '0) ? (first & fits) : (second & fits);
    if ((cands & crit) != '0) return rr_pick(cands & crit, per_class ? last_c[1] : last_g);
    if (cands != '0) return rr_pick(cands, per_class ? last_c[0] : last_g);
    return -1;
  endfunction

  function void grant(int unsigned d, int unsigned w, bit cls);
    held[d]++;
    hw[d].push_back(w);
    in_use += w;
    waitc[d]    = 0;
    last_g      = d;
    last_c[cls] = d;
  endfunction

  // Weight of the oldest grant of d (released by the next rel).
  function int unsigned oldest_w(int unsigned d);
    return (hw[d].size() > 0) ? hw[d][0] : 0;
  endfunction

  function void release_w(int unsigned d);
    if (hw[d].size() == 0) return;
    in_use -= hw[d][0];
    void'(hw[d].pop_front());
    held[d]--;
  endfunction
endclass
