// Reference model of the dependency table: parent sets per child, an acyclicity check by
// depth-first search over the candidate table (its own method, not the closure of the design),
// and the three published per-domain functions.
class dep_model;
  int unsigned        num_pd;
  bit          [31:0] tab    [32];  // tab[c][p]: p is a parent of c

  function new(int unsigned num_pd);
    this.num_pd = num_pd;
    clear();
  endfunction

  function void clear();
    foreach (tab[i]) tab[i] = '0;
  endfunction

  // True when x is reachable from c by following parent edges of table t (x is an ancestor of c,
  // or c itself when x == c).
  static function bit reaches(const ref bit [31:0] t[32], input int unsigned n,
                              input int unsigned c, input int unsigned x);
    bit          [31:0] seen;
    int unsigned        todo [$];
    seen = '0;
    todo.push_back(c);
    while (todo.size() != 0) begin
      int unsigned v = todo.pop_back();
      if (v == x) return 1'b1;
      if (seen[v]) continue;
      seen[v] = 1'b1;
      for (int unsigned p = 0; p < n; p++) if (t[v][p] && !seen[p]) todo.push_back(p);
    end
    return 1'b0;
  endfunction

  // True when table t has a directed cycle (colour depth-first search from every node).
  static function bit has_cycle(const ref bit [31:0] t[32], input int unsigned n);
    for (int unsigned c = 0; c < n; c++) begin
      for (int unsigned p = 0; p < n; p++) begin
        if (t[c][p] && reaches(t, n, p, c)) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Would replacing the row of child with parents be refused?
  function bit refuses(int unsigned child, bit [31:0] parents);
    bit [31:0] cand[32];
    cand        = tab;
    cand[child] = parents;
    return has_cycle(cand, num_pd);
  endfunction

  function bit is_ancestor(int unsigned anc, int unsigned c);
    return (anc != c) && reaches(tab, num_pd, c, anc);
  endfunction

  // raise[p] = some child c of p has need_on[c]
  static function bit [31:0] f_raise(const ref bit [31:0] t[32], input int unsigned n,
                                     input bit [31:0] need);
    bit [31:0] r = '0;
    for (int unsigned c = 0; c < n; c++) if (need[c]) r |= t[c];
    return r;
  endfunction

  // parents_ready[c] = every parent p of c has is_on[p]
  static function bit [31:0] f_pready(const ref bit [31:0] t[32], input int unsigned n,
                                      input bit [31:0] on);
    bit [31:0] r = '0;
    for (int unsigned c = 0; c < n; c++) r[c] = ((t[c] & ~on) == '0);
    return r;
  endfunction

  // children_clear[p] = no child of p has need_on
  static function bit [31:0] f_cclear(const ref bit [31:0] t[32], input int unsigned n,
                                      input bit [31:0] need);
    bit [31:0] m = ((n == 32) ? 32'hFFFF_FFFF : ((32'd1 << n) - 1));
    return ~f_raise(t, n, need) & m;
  endfunction
endclass
