// Dependency matrix: parent/child table of the power domains.
// Function : table A[child][parent], written one row (a child's parent set) at a time. A write
//            is checked against the transitive closure T (T[x][y]: y is an ancestor of x): it is
//            refused when the child is its own parent or is an ancestor of one of the new
//            parents. After an accepted write T is recomputed by Warshall's algorithm, one pivot
//            per cycle. Per domain, registered: raise (a child needs it ON), parents-ready (every
//            parent is ON), children-clear (no child needs it ON).
// Latency  : write accepted in cycle t: response pulse, new row and outputs from the new table in
//            t+1; closure recompute busy t+1 .. t+NUM_PD, next write accepted from t+NUM_PD+1.
//            Outputs follow need_on_i / is_on_i one cycle later.
// Handshake: wr_i.valid / wr_ready_o; rsp_o.done single-cycle pulse, with error when refused.
module arp_dep_matrix
  import arp_pkg::*;
#(
    parameter int unsigned NUM_PD = 3
) (
    // Clock and reset
    input  logic                                  aon_clk_i,
    input  logic                                  aon_rst_ni,       // also sampled by assertions
    // Register block: checked row writes, their response, read-back and recompute status
    input  arp_dep_wr_t                           wr_i,
    output logic                                  wr_ready_o,
    output arp_dep_rsp_t                          rsp_o,
    output logic         [NUM_PD-1:0][NUM_PD-1:0] row_o,
    output logic                                  busy_o,
    // Policy units: state of each domain and the dependency decisions
    input  logic         [NUM_PD-1:0]             need_on_i,
    input  logic         [NUM_PD-1:0]             is_on_i,
    output logic         [NUM_PD-1:0]             raise_o,
    output logic         [NUM_PD-1:0]             parents_ready_o,
    output logic         [NUM_PD-1:0]             children_clear_o
);

  `include "arp_assert.svh"

  // ----------------------------------------------------------------------------------------------
  // Parameters
  // ----------------------------------------------------------------------------------------------
  if (NUM_PD < 1 || NUM_PD > MAX_PD) begin : g_chk_num_pd
    $error("arp_dep_matrix: NUM_PD out of range");
  end

  localparam int unsigned PIV_W = PD_IDX_W;  // pivot index (NUM_PD <= 32)

  // ----------------------------------------------------------------------------------------------
  // Table, closure and recompute state
  // ----------------------------------------------------------------------------------------------
  logic [NUM_PD-1:0][NUM_PD-1:0] a_q;  // [child][parent]
  logic [NUM_PD-1:0][NUM_PD-1:0] a_d;
  logic [NUM_PD-1:0][NUM_PD-1:0] t_q;  // closure, [descendant][ancestor]
  logic [NUM_PD-1:0][NUM_PD-1:0] t_d;
  logic busy_q;
  logic busy_d;
  logic [PIV_W-1:0] piv_q;
  logic [PIV_W-1:0] piv_d;
  arp_dep_rsp_t rsp_q;
  arp_dep_rsp_t rsp_d;

  // ----------------------------------------------------------------------------------------------
  // Row write and cycle check (one cycle, against the closure of the current table)
  // ----------------------------------------------------------------------------------------------
  logic wr_take;  // write handshake
  logic child_ok;  // child index within NUM_PD
  logic [PD_IDX_W-1:0] child;
  logic [NUM_PD-1:0] parents;  // parent bits past NUM_PD are ignored
  logic [NUM_PD-1:0] anc_col;  // anc_col[p] = T[p][child]: child is an ancestor of p
  logic cyc;  // the write would close a cycle
  logic wr_ok;  // accepted

  assign wr_take  = wr_i.valid && wr_ready_o;
  assign child    = wr_i.child;
  assign child_ok = (32'(child) < NUM_PD);
  assign parents  = wr_i.parents[NUM_PD-1:0];

  // Only a path that ends at the child can close a cycle, and such a path never uses the child's
  // own row, so the closure of the current table gives the exact answer for the new row.
  always_comb begin
    anc_col = '0;
    for (int unsigned p = 0; p < NUM_PD; p++) begin
      for (int unsigned c = 0; c < NUM_PD; c++) begin
        if (32'(child) == c) begin
          anc_col[p] = t_q[p][c];
        end
      end
    end
  end

  always_comb begin
    cyc = ((parents & anc_col) != '0);
    for (int unsigned c = 0; c < NUM_PD; c++) begin
      if (32'(child) == c && parents[c]) begin
        cyc = 1'b1;
      end
    end
  end

  assign wr_ok = wr_take && child_ok && !cyc;

  always_comb begin
    a_d = a_q;
    for (int unsigned c = 0; c < NUM_PD; c++) begin
      if (wr_ok && 32'(child) == c) begin
        a_d[c] = parents;
      end
    end
  end

  always_comb begin
    rsp_d.done  = wr_take;
    rsp_d.error = wr_take && !wr_ok;
  end

  // ----------------------------------------------------------------------------------------------
  // Closure recompute: T = A at an accepted write, then pivot k = 0 .. NUM_PD-1, one per cycle:
  // T[i][j] |= T[i][k] & T[k][j]
  // ----------------------------------------------------------------------------------------------
  logic [NUM_PD-1:0] piv_row;  // T[k][*]
  logic [NUM_PD-1:0] piv_col;  // T[*][k]

  always_comb begin
    piv_row = '0;
    piv_col = '0;
    for (int unsigned k = 0; k < NUM_PD; k++) begin
      if (32'(piv_q) == k) begin
        piv_row = t_q[k];
        for (int unsigned i = 0; i < NUM_PD; i++) begin
          piv_col[i] = t_q[i][k];
        end
      end
    end
  end

  always_comb begin
    t_d    = t_q;
    busy_d = busy_q;
    piv_d  = piv_q;
    if (wr_ok) begin
      t_d    = a_d;
      busy_d = 1'b1;
      piv_d  = '0;
    end else if (busy_q) begin
      for (int unsigned i = 0; i < NUM_PD; i++) begin
        t_d[i] = t_q[i] | (piv_col[i] ? piv_row : '0);
      end
      if (32'(piv_q) == NUM_PD - 1) begin
        busy_d = 1'b0;
        piv_d  = '0;
      end else begin
        piv_d = piv_q + 1'b1;
      end
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Decisions, registered, from the table as it stands after this cycle's write
  // ----------------------------------------------------------------------------------------------
  logic [NUM_PD-1:0] raise_q;
  logic [NUM_PD-1:0] raise_d;
  logic [NUM_PD-1:0] parents_ready_q;
  logic [NUM_PD-1:0] parents_ready_d;
  logic [NUM_PD-1:0] children_clear_q;
  logic [NUM_PD-1:0] children_clear_d;

  // raise[p]: some child c of p needs ON. parents_ready[c]: every parent p of c is ON.
  always_comb begin
    for (int unsigned p = 0; p < NUM_PD; p++) begin
      raise_d[p] = 1'b0;
      for (int unsigned c = 0; c < NUM_PD; c++) begin
        raise_d[p] = raise_d[p] | (a_d[c][p] & need_on_i[c]);
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NUM_PD; c++) begin
      parents_ready_d[c] = ((a_d[c] & ~is_on_i) == '0);
    end
  end

  assign children_clear_d = ~raise_d;

  // ----------------------------------------------------------------------------------------------
  // Registers
  // ----------------------------------------------------------------------------------------------
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      a_q              <= '0;
      t_q              <= '0;
      busy_q           <= 1'b0;
      piv_q            <= '0;
      rsp_q            <= '0;
      raise_q          <= '0;
      parents_ready_q  <= '1;
      children_clear_q <= '1;
    end else begin
      a_q              <= a_d;
      t_q              <= t_d;
      busy_q           <= busy_d;
      piv_q            <= piv_d;
      rsp_q            <= rsp_d;
      raise_q          <= raise_d;
      parents_ready_q  <= parents_ready_d;
      children_clear_q <= children_clear_d;
    end
  end

  assign wr_ready_o       = !busy_q;
  assign busy_o           = busy_q;
  assign rsp_o            = rsp_q;
  assign row_o            = a_q;
  assign raise_o          = raise_q;
  assign parents_ready_o  = parents_ready_q;
  assign children_clear_o = children_clear_q;

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
`ifdef ARP_CHECKERS
  logic [NUM_PD-1:0] t_diag;  // T[i][i]: i is its own ancestor
  logic              a_in_t;  // every edge of A is in T

  always_comb begin
    for (int unsigned i = 0; i < NUM_PD; i++) begin
      t_diag[i] = t_q[i][i];
    end
    a_in_t = 1'b1;
    for (int unsigned i = 0; i < NUM_PD; i++) begin
      a_in_t = a_in_t && ((a_q[i] & ~t_q[i]) == '0);
    end
  end
`endif

  // Response: error only with done; the table changes only through an accepted write
  `ARP_ASSERT_EXPR(a_err_with_done, !rsp_o.error || rsp_o.done, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_table_only_by_write, !wr_ok |=> $stable(a_q), aon_clk_i, aon_rst_ni)
  // No write taken while the closure is recomputed
  `ARP_ASSERT_EXPR(a_no_write_busy, !(busy_q && wr_take), aon_clk_i, aon_rst_ni)
  // The table stays acyclic: the settled closure has no domain as its own ancestor, and holds A
  `ARP_ASSERT_EXPR(a_acyclic, busy_q || (t_diag == '0), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_closure_has_a, busy_q || a_in_t, aon_clk_i, aon_rst_ni)
  // Register block protocol: a write is held until taken
  `ARP_ASSERT(a_wr_held, wr_i.valid && !wr_ready_o |=> wr_i.valid && $stable(wr_i), aon_clk_i,
              aon_rst_ni)

  `ARP_ASSERT_KNOWN(a_rsp_known, rsp_o, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_ready_known, wr_ready_o, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_out_known, {raise_o, parents_ready_o, children_clear_o}, aon_clk_i,
                    aon_rst_ni)

endmodule
