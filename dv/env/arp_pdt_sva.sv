// Protocol assertions on the PLL, voltage regulator and thermal sensor pins and on thermtrip_o
// (specification: integration, PLL / voltage regulator / thermal sensor; thermal manager,
// emergency sequence), sampled on aon_clk. Bound into the top-level test bench. The models drive
// their outputs at the falling edge of aon_clk, the design at the rising edge, so both are
// sampled half a cycle from their change. The regulator request may fall without an
// acknowledge only on a fault clear: the unit checker tests that rule, not this module.
module arp_pdt_sva
  import arp_tb_cfg_pkg::*;
(
          arp_pmu_intf pins,
    input logic        chk_en  // por released and the models out of reset
);
  logic clk;
  assign clk = pins.aon_clk;

  for (genvar p = 0; p < NUM_PLL; p++) begin : g_pll
    // The setting changes only while the enable is low, and is in place before the enable rises
    a_pll_cfg_stable :
    assert property (@(posedge clk) disable iff (!chk_en) pins.pll_en[p] |-> $stable(
        pins.pll_cfg[p]
    ))
    else $error("PLL %0d: pll_cfg_o changed while pll_en_o was high or rising", p);
    // Model side: the lock is low while the enable is low (unless the test makes the model break
    // the pin protocol)
    a_pll_lock_en :
    assert property (@(posedge clk) disable iff (!chk_en || pins.pll_lock_hold[p]) !$past(
        pins.pll_en[p]
    ) |-> !pins.pll_lock[p])
    else $error("PLL %0d: model lock high while the enable was low", p);
    a_pll_known :
    assert property (@(posedge clk) disable iff (!chk_en) !$isunknown(
        {pins.pll_en[p], pins.pll_cfg[p]}
    ))
    else $error("PLL %0d: enable or setting unknown", p);
  end

  for (genvar k = 0; k < NUM_DVFS; k++) begin : g_vreg
    // The code is stable while the request or the acknowledge is high, and set before the request
    a_vreg_code_stable :
    assert property (@(posedge clk) disable iff (!chk_en) $changed(
        pins.vreg_code[k]
    ) |-> (!pins.vreg_req[k] && !$past(
        pins.vreg_req[k]
    ) && !$past(
        pins.vreg_ack[k]
    )))
    else $error("regulator %0d: vreg_code_o changed during a handshake", k);
    // A new request only once the previous acknowledge has fallen
    a_vreg_req_rise :
    assert property (@(posedge clk) disable iff (!chk_en) $rose(
        pins.vreg_req[k]
    ) |-> !$past(
        pins.vreg_ack[k]
    ))
    else $error("regulator %0d: vreg_req_o rose while the acknowledge was high", k);
    // Model side: the acknowledge follows the request
    a_vreg_ack_rise :
    assert property (@(posedge clk) disable iff (!chk_en) $rose(
        pins.vreg_ack[k]
    ) |-> pins.vreg_req[k])
    else $error("regulator %0d: model acknowledge rose without a request", k);
    a_vreg_known :
    assert property (@(posedge clk) disable iff (!chk_en) !$isunknown(
        {pins.vreg_req[k], pins.vreg_code[k]}
    ))
    else $error("regulator %0d: request or code unknown", k);
  end

  for (genvar s = 0; s < NUM_SENSOR; s++) begin : g_ts
    // The request is held until the acknowledge (never withdrawn) ...
    a_ts_req_fall :
    assert property (@(posedge clk) disable iff (!chk_en) $fell(
        pins.ts_req[s]
    ) |-> $past(
        pins.ts_ack[s]
    ))
    else $error("sensor %0d: ts_req_o fell before the acknowledge", s);
    // ... and a new request waits for the acknowledge to fall
    a_ts_req_rise :
    assert property (@(posedge clk) disable iff (!chk_en) $rose(
        pins.ts_req[s]
    ) |-> !$past(
        pins.ts_ack[s]
    ))
    else $error("sensor %0d: ts_req_o rose while the acknowledge was high", s);
    // Model side: the data are stable while the acknowledge is high
    a_ts_data_stable :
    assert property (@(posedge clk) disable iff (!chk_en) pins.ts_ack[s] && $past(
        pins.ts_ack[s]
    ) |-> $stable(
        pins.ts_data[s]
    ))
    else $error("sensor %0d: model data changed while the acknowledge was high", s);
    a_ts_known :
    assert property (@(posedge clk) disable iff (!chk_en) !$isunknown(pins.ts_req[s]))
    else $error("sensor %0d: request unknown", s);
  end

  // Once high, thermtrip_o stays high until power-on reset
  a_thermtrip_hold :
  assert property (@(posedge clk) disable iff (!pins.por_n) $past(
      pins.thermtrip
  ) |-> pins.thermtrip)
  else $error("thermtrip_o fell without a power-on reset");
  a_thermtrip_known :
  assert property (@(posedge clk) disable iff (!chk_en) !$isunknown(pins.thermtrip))
  else $error("thermtrip_o unknown");
endmodule

bind tb_arp_pmu arp_pdt_sva u_pdt_sva (
    .pins  (pmu_if),
    .chk_en(pmu_if.clk_mon_en)
);
