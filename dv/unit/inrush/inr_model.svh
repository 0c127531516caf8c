// Reference model of the inrush arbiter: the weights held (up to two grants per domain, released
// oldest first), the in-use sum, each request's waiting time and the round-robin state, and the
// grants the specification gives in a cycle (several per cycle, at most one per domain):
//  - candidates: the oldest aged requests while any first request is aged (only first requests
//    age), otherwise every waiting request;
//  - order: first requests before second ones, latency-critical before the others within each,
//    then the round-robin order of the class (indices above its last winner ascending, then the
//    others ascending);
//  - prefix rule: every candidate whose weight, summed with those of every candidate before it
//    in the order, fits the slack (budget less the weight kept after this cycle's releases);
//  - fallback when the prefix grants nothing: one grant to the first candidate of the order whose
//    own weight fits (or any, with nothing kept), among the first requests while any waits, and
//    only the first of the order while a first request is aged;
//  - each class with a grant takes as its last winner its granted domain latest in its order.
// One point the specification leaves open is kept open, and a grant is accepted when it matches
// either variant: whether "waited age cycles" counts the first waiting cycle (aged at a wait of
// age or more, or of age + 1 or more).
class inr_model;
  int unsigned num_pd;
  int unsigned held[32];  // grants held
  int unsigned hw[32][$];  // weights held, oldest first (sampled at the grant decision)
  int unsigned waitc[32];  // cycles spent waiting without a grant
  int unsigned in_use;
  int last_c[2];  // last winner per class (0 normal, 1 latency-critical)
  bit fallback;  // the last decide() gave its grant by the fallback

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
    // no winner since reset: the order starts at index 0, as after a winner num_pd - 1
    last_c[0] = num_pd - 1;
    last_c[1] = num_pd - 1;
  endfunction

  // Position of d in the round-robin order after last winner ptr (0: first, num_pd - 1: ptr).
  function int unsigned rr_pos(int unsigned d, int ptr);
    return (d + 2 * num_pd - ptr - 1) % num_pd;
  endfunction

  // The candidates of set s in the order of the specification, appended to q.
  function void order_group(bit [31:0] s, int ptr, ref int q[$]);
    for (int unsigned k = 0; k < num_pd; k++) begin
      int unsigned d = (ptr + 1 + k) % num_pd;
      if (s[d]) q.push_back(d);
    end
  endfunction

  // Aged first requests for age threshold age and reading ia (0 or 1).
  function bit [31:0] aged_set(bit [31:0] elig, bit [31:0] second, int unsigned age,
                               int unsigned ia);
    bit [31:0] a = '0;
    for (int unsigned d = 0; d < num_pd; d++) begin
      if (elig[d] && !second[d] && waitc[d] >= age + ia) a[d] = 1'b1;
    end
    return a;
  endfunction

  // Grants of one cycle for reading ia. elig: waiting requests; second: those of them that are
  // second requests; w: each domain's weight by its request's kind; kept: the weight kept after
  // this cycle's releases.
  function bit [31:0] decide(bit [31:0] elig, bit [31:0] second, int unsigned w[32],
                             bit [31:0] crit, int unsigned budget, int unsigned kept,
                             int unsigned age, int unsigned ia);
    bit          [31:0] aged;
    bit          [31:0] cands;
    bit          [31:0] first;
    bit          [31:0] g;
    int                 q     [$];
    int                 slack;
    int unsigned        s;
    first = elig & ~second;
    aged  = aged_set(elig, second, age, ia);
    slack = int'(budget) - int'(kept);
    g     = '0;
    if (aged != '0) begin
      int unsigned oldest = 0;
      cands = '0;
      for (int unsigned d = 0; d < num_pd; d++) if (aged[d] && waitc[d] > oldest) oldest = waitc[d];
      for (int unsigned d = 0; d < num_pd; d++) if (aged[d] && waitc[d] == oldest) cands[d] = 1;
    end else begin
      cands = elig;
    end
    order_group(cands & first & crit, last_c[1], q);
    order_group(cands & first & ~crit, last_c[0], q);
    order_group(cands & second & crit, last_c[1], q);
    order_group(cands & second & ~crit, last_c[0], q);
    // prefix rule
    s = 0;
    foreach (q[i]) begin
      s += w[q[i]];
      if (int'(s) > slack) break;
      g[q[i]] = 1'b1;
    end
    fallback = 1'b0;
    if (g != '0 || q.size() == 0) return g;
    // fallback: one grant at most
    fallback = 1'b1;
    foreach (q[i]) begin
      bit fit = (int'(w[q[i]]) <= slack) || (kept == 0);
      if (first != '0 && !first[q[i]]) break;  // first requests wait: only they may have it
      if (fit) begin
        g[q[i]] = 1'b1;
        break;
      end
      if (aged != '0) break;  // aged: only the first of the order
    end
    return g;
  endfunction

  // Takes the grants of a cycle: weights, waits, and each class's last winner (its granted
  // domain latest in its round-robin order).
  function void grant_all(bit [31:0] g, int unsigned w[32], bit [31:0] crit);
    int          best[2];
    int unsigned bpos[2];
    best[0] = -1;
    best[1] = -1;
    bpos[0] = 0;
    bpos[1] = 0;
    for (int unsigned d = 0; d < num_pd; d++) begin
      int c;
      if (!g[d]) continue;
      held[d]++;
      hw[d].push_back(w[d]);
      in_use += w[d];
      waitc[d] = 0;
      c        = crit[d] ? 1 : 0;
      if (best[c] < 0 || rr_pos(d, last_c[c]) > bpos[c]) begin
        best[c] = d;
        bpos[c] = rr_pos(d, last_c[c]);
      end
    end
    for (int c = 0; c < 2; c++) if (best[c] >= 0) last_c[c] = best[c];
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
