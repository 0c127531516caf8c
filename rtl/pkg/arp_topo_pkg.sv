// Arroyo-PMU topology tables shared by the configuration wrappers.
// Function : constant functions that build the static topology parameters of arp_pmu_top from
//            the configuration sizes: clock c in power domain c mod NUM_PD (so clock d is the
//            first clock of domain d); the clocks of domains 2k and 2k+1 (k < NUM_DVFS) form DVFS
//            domain k on PLL k; reset domain r in power domain r mod NUM_PD on that domain's
//            first clock; even device slots reset to Q-Channel, odd slots to P-Channel. Each
//            wrapper gives its own bridge table.
// Latency  : none (constant functions only).
// Handshake: none.
package arp_topo_pkg;

  import arp_pkg::*;

  function automatic logic [MAX_CLK-1:0][PD_IDX_W-1:0] arp_topo_clk_pd(int unsigned num_clk,
                                                                       int unsigned num_pd);
    logic [MAX_CLK-1:0][PD_IDX_W-1:0] t = '0;
    for (int unsigned c = 0; c < num_clk; c++) t[c] = PD_IDX_W'(c % num_pd);
    return t;
  endfunction

  function automatic logic [MAX_CLK-1:0][DVFS_IDX_W-1:0] arp_topo_clk_dvfs(
      int unsigned num_clk, int unsigned num_pd, int unsigned num_dvfs);
    logic [MAX_CLK-1:0][DVFS_IDX_W-1:0] t = '1;
    for (int unsigned c = 0; c < num_clk; c++) begin
      if ((c % num_pd) < 2 * num_dvfs) t[c] = DVFS_IDX_W'((c % num_pd) / 2);
    end
    return t;
  endfunction

  function automatic logic [MAX_DVFS-1:0][PLL_IDX_W-1:0] arp_topo_dvfs_pll(int unsigned num_dvfs);
    logic [MAX_DVFS-1:0][PLL_IDX_W-1:0] t = '0;
    for (int unsigned k = 0; k < num_dvfs; k++) t[k] = PLL_IDX_W'(k);
    return t;
  endfunction

  function automatic logic [MAX_RST-1:0][PD_IDX_W-1:0] arp_topo_rst_pd(int unsigned num_rst,
                                                                       int unsigned num_pd);
    logic [MAX_RST-1:0][PD_IDX_W-1:0] t = '0;
    for (int unsigned r = 0; r < num_rst; r++) t[r] = PD_IDX_W'(r % num_pd);
    return t;
  endfunction

  function automatic logic [MAX_RST-1:0][CLK_IDX_W-1:0] arp_topo_rst_clk(int unsigned num_rst,
                                                                         int unsigned num_pd);
    logic [MAX_RST-1:0][CLK_IDX_W-1:0] t = '0;
    for (int unsigned r = 0; r < num_rst; r++) t[r] = CLK_IDX_W'(r % num_pd);
    return t;
  endfunction

  function automatic logic [MAX_PD-1:0][MAX_SLOT-1:0][1:0] arp_topo_slot_type(
      int unsigned num_pd, int unsigned num_slot);
    logic [MAX_PD-1:0][MAX_SLOT-1:0][1:0] t = '0;
    for (int unsigned d = 0; d < num_pd; d++) begin
      for (int unsigned s = 0; s < num_slot; s++) begin
        t[d][s] = (s % 2 == 0) ? SLOT_QCH : SLOT_PCH;
      end
    end
    return t;
  endfunction

endpackage
