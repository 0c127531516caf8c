// Reference model, dependency table: the parent set of every child as software wrote it, with
// the cycle check of the dependency section (a row that makes a domain its own parent or its own
// ancestor is refused and changes nothing), and the history of earlier rows: a row write changes
// the table between its issue and its APB completion, and every earlier row of a child counts
// until the write that replaced it completed.
class arp_ref_dep_table;

  localparam longint INF = 64'h3FFF_FFFF_FFFF_FFFF;

  arp_ref_model m;

  // parents[c] bit p: p is a parent of c
  logic [31:0] parents[NUM_PD];
  // Earlier rows of each child and the cycle each stopped governing (INF while its replacing
  // write is in flight)
  logic [31:0] old_rows[NUM_PD][$];
  longint old_row_end[NUM_PD][$];
  bit dep_refused;  // DEP_STATUS refused flag: the last row write was refused

  function new(arp_ref_model m);
    this.m = m;
  endfunction

  function void reset();
    for (int d = 0; d < NUM_PD; d++) begin
      parents[d] = '0;
      old_rows[d].delete();
      old_row_end[d].delete();
    end
    dep_refused = 1'b0;
  endfunction

  // True when a is an ancestor of b (a reachable from b through parent links).
  function bit is_ancestor(int unsigned a, int unsigned b);
    logic [31:0] seen;
    logic [31:0] front;
    logic [31:0] nxt;
    seen  = '0;
    front = parents[b];
    while (front != '0) begin
      if (front[a]) return 1'b1;
      seen = seen | front;
      nxt  = '0;
      for (int p = 0; p < NUM_PD; p++) if (front[p]) nxt = nxt | parents[p];
      front = nxt & ~seen;
    end
    return 1'b0;
  endfunction

  function bit dep_row_refused(int unsigned c, logic [31:0] row);
    if (row[c]) return 1'b1;
    for (int p = 0; p < NUM_PD; p++) begin
      if (row[p] && is_ancestor(c, p)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A row write of child c was taken: the old row governs until the write completes.
  function void row_written(int unsigned c, logic [31:0] row);
    old_rows[c].push_back(parents[c]);
    old_row_end[c].push_back(INF);
    parents[c]  = row & 32'((64'd1 << NUM_PD) - 1);
    dep_refused = 1'b0;
  endfunction

  // A dependency row write of child c completed on APB: the new row governs from then on.
  function void dep_write_done(int unsigned c);
    foreach (old_row_end[c][i]) if (old_row_end[c][i] == INF) old_row_end[c][i] = m.now;
  endfunction

  // Edge child c -> parent p: in force at some time since cycle t0 (maybe), or all the time since.
  function bit edge_maybe(int unsigned c, int unsigned p, longint t0);
    if (parents[c][p]) return 1'b1;
    foreach (old_rows[c][i]) if (old_rows[c][i][p] && old_row_end[c][i] >= t0) return 1'b1;
    return 1'b0;
  endfunction

  function bit edge_sure(int unsigned c, int unsigned p, longint t0);
    if (!parents[c][p]) return 1'b0;
    foreach (old_rows[c][i]) if (!old_rows[c][i][p] && old_row_end[c][i] >= t0) return 1'b0;
    return 1'b1;
  endfunction
endclass
