// Dependency rule at the pins as concurrent assertions (the specification's dependency matrix:
// a domain is ON, or in a transition to or from ON, only while all its parents are ON). A
// domain whose logic or RAM power switch is on is ON or in a transition through ON, so for every
// pair of the rule matrix (child c, parent p; the scoreboard's table with the exemptions it keeps
// for a newly added parent of a child that is ON, and for a child whose row write is open) the
// parent must show the ON controls and isolation off in every cycle the child's switch is on.
// Sampled at the rising edge of aon_clk while chk_en is high.
module arp_dep_sva
  import arp_tb_cfg_pkg::*;
(
          arp_pmu_intf pins,   // the PMU's always-on pins; dep_rule[c][p] from the scoreboard
    input logic        chk_en  // checks on (off in reset)
);
  logic clk;
  assign clk = pins.aon_clk;

  for (genvar c = 0; c < NUM_PD; c++) begin : g_child
    for (genvar p = 0; p < NUM_PD; p++) begin : g_parent
      if (c != p) begin : g_pair
        a_parent_on :
        assert property (@(posedge clk) disable iff (!chk_en)
            (pins.dep_rule[c][p] && (!pins.lgcpwrn[c] || !pins.rampwrn[c])) |->
            (!pins.lgcpwrn[p] && pins.lgcretn[p] && !pins.rampwrn[p] && pins.ramretn[p] &&
             !pins.iso_en[p]))
        else $error("DEPENDENCY: PD%0d powered while its parent PD%0d is not ON", c, p);
      end
    end
  end
endmodule
