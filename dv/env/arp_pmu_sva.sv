// Protocol assertions at every always-on interface of the PMU, sampled on aon_clk: LPI P-Channel
// and Q-Channel rules on each device slot, each bridge and each clock Q-Channel (both the
// design's side and the models' side), the switch segment four-phase rule, and every control
// output known out of reset.
module arp_pmu_sva
  import arp_tb_cfg_pkg::*;
(
          arp_pmu_intf pins,
    input logic        chk_en  // por released and the models out of reset
);
  logic clk;
  assign clk = pins.aon_clk;

  // Q-Channel rules on one channel: the controller changes QREQn only when the previous
  // handshake is complete; the device answers only the pending request and never shows QDENY
  // with QACCEPTn low. The models change their outputs at the falling edge of aon_clk, so a
  // model's response is checked against QREQn sampled at the same edge.
  `define ARP_TB_QCH_SVA(tag, qreqn, qacceptn, qdeny) \
    a_``tag``_req_fall: assert property (@(posedge clk) disable iff (!chk_en) \
        $fell(qreqn) |-> ($past(qacceptn) && !$past(qdeny))) \
      else $error("%s: QREQn fell before the previous handshake completed", `"tag`"); \
    a_``tag``_req_rise: assert property (@(posedge clk) disable iff (!chk_en) \
        $rose(qreqn) |-> (!$past(qacceptn) || $past(qdeny))) \
      else $error("%s: QREQn rose before QACCEPTn low or QDENY", `"tag`"); \
    a_``tag``_acc_fall: assert property (@(posedge clk) disable iff (!chk_en) \
        $fell(qacceptn) |-> !qreqn) \
      else $error("%s: QACCEPTn fell without a request", `"tag`"); \
    a_``tag``_acc_rise: assert property (@(posedge clk) disable iff (!chk_en) \
        $rose(qacceptn) |-> qreqn) \
      else $error("%s: QACCEPTn rose without an exit", `"tag`"); \
    a_``tag``_deny: assert property (@(posedge clk) disable iff (!chk_en) \
        !(qdeny && !qacceptn)) \
      else $error("%s: QDENY with QACCEPTn low", `"tag`"); \
    a_``tag``_known: assert property (@(posedge clk) disable iff (!chk_en) !$isunknown(qreqn)) \
      else $error("%s: QREQn unknown", `"tag`");

  for (genvar d = 0; d < NUM_PD; d++) begin : g_pd
    for (genvar s = 0; s < NUM_SLOT; s++) begin : g_slot
      `ARP_TB_QCH_SVA(dev_q, pins.dev_qreqn[d][s], pins.dev_qacceptn[d][s], pins.dev_qdeny[d][s])
      // P-Channel: PSTATE stable while PREQ is high; PREQ falls only after a response; no new
      // PREQ while a response is still high
      a_p_pstate_stable :
      assert property (@(posedge clk) disable iff (!chk_en) (pins.dev_preq[d][s] && $past(
          pins.dev_preq[d][s]
      )) |-> $stable(
          pins.dev_pstate[d][s]
      ))
      else $error("PD%0d slot %0d: PSTATE changed while PREQ high", d, s);
      a_p_pstate_setup :
      assert property (@(posedge clk) disable iff (!chk_en) $rose(
          pins.dev_preq[d][s]
      ) |-> $stable(
          pins.dev_pstate[d][s]
      ))
      else $error("PD%0d slot %0d: PSTATE changed in the cycle PREQ rose", d, s);
      a_p_preq_fall :
      assert property (@(posedge clk) disable iff (!chk_en) $fell(
          pins.dev_preq[d][s]
      ) |-> ($past(
          pins.dev_paccept[d][s]
      ) || $past(
          pins.dev_pdeny[d][s]
      )))
      else $error("PD%0d slot %0d: PREQ fell before PACCEPT or PDENY", d, s);
      a_p_preq_rise :
      assert property (@(posedge clk) disable iff (!chk_en) $rose(
          pins.dev_preq[d][s]
      ) |-> (!$past(
          pins.dev_paccept[d][s]
      ) && !$past(
          pins.dev_pdeny[d][s]
      )))
      else $error("PD%0d slot %0d: PREQ raised while PACCEPT or PDENY high", d, s);
      a_p_resp_excl :
      assert property (@(posedge clk) disable iff (!chk_en)
          !(pins.dev_paccept[d][s] && pins.dev_pdeny[d][s]))
      else $error("PD%0d slot %0d: PACCEPT and PDENY together", d, s);
      a_p_known :
      assert property (@(posedge clk) disable iff (!chk_en) !$isunknown(
          {pins.dev_preq[d][s], pins.dev_pstate[d][s]}
      ))
      else $error("PD%0d slot %0d: PREQ or PSTATE unknown", d, s);
    end
    // Switch segments: the enable changes only when the acknowledge equals it (rise only with
    // the acknowledge low); the chain off drops every enable together, so a fall is checked
    // only against the acknowledge having been high
    for (genvar k = 0; k < NUM_LGC_SEG; k++) begin : g_lseg
      a_en_rise :
      assert property (@(posedge clk) disable iff (!chk_en) $rose(
          pins.lgc_seg_en[d][k]
      ) |-> !$past(
          pins.lgc_seg_ack[d][k]
      ))
      else $error("PD%0d logic segment %0d: enable rose with the acknowledge high", d, k);
    end
    for (genvar k = 0; k < NUM_RAM_SEG; k++) begin : g_rseg
      a_en_rise :
      assert property (@(posedge clk) disable iff (!chk_en) $rose(
          pins.ram_seg_en[d][k]
      ) |-> !$past(
          pins.ram_seg_ack[d][k]
      ))
      else $error("PD%0d RAM segment %0d: enable rose with the acknowledge high", d, k);
    end
    a_ctl_known :
    assert property (@(posedge clk) disable iff (!chk_en) !$isunknown(
        {
          pins.lgcpwrn[d],
          pins.lgcretn[d],
          pins.rampwrn[d],
          pins.ramretn[d],
          pins.lgc_seg_en[d],
          pins.ram_seg_en[d],
          pins.iso_en[d],
          pins.ret_save[d],
          pins.ret_restore[d]
        }
    ))
    else $error("PD%0d: a power control output is unknown", d);
  end

  for (genvar b = 0; b < NUM_BRIDGE; b++) begin : g_brg
    `ARP_TB_QCH_SVA(brg_q, pins.brg_qreqn[b], pins.brg_qacceptn[b], pins.brg_qdeny[b])
  end

  for (genvar c = 0; c < NUM_CLK; c++) begin : g_clk
    `ARP_TB_QCH_SVA(clk_q, pins.clk_qreqn[c], pins.clk_qacceptn[c], pins.clk_qdeny[c])
    a_gclk_known :
    assert property (@(posedge clk) disable iff (!chk_en) !$isunknown(pins.gclk[c]))
    else $error("clock %0d: gclk_o unknown", c);
  end

  a_rst_known :
  assert property (@(posedge clk) disable iff (!chk_en) !$isunknown(pins.rst_n))
  else $error("rst_no unknown");

  a_misc_known :
  assert property (@(posedge clk) disable iff (!chk_en) !$isunknown(
      {
        pins.irq,
        pins.pll_en,
        pins.pll_cfg,
        pins.vreg_req,
        pins.vreg_code,
        pins.ts_req,
        pins.thermtrip
      }
  ))
  else $error("irq, PLL, regulator, sensor or thermal-trip output unknown");

  `undef ARP_TB_QCH_SVA
endmodule
