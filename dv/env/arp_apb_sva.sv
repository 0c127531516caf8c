// APB4 protocol assertions at the register port: the requester's rules (this test bench) and the
// completer's (the design): setup before access, request stable through the access phase,
// PREADY, PRDATA and PSLVERR known when sampled, outputs known out of reset.
module arp_apb_sva (
    arp_apb_intf bus
);
  logic rst_n;
  assign rst_n = bus.presetn;

  // Requester: PENABLE only in the cycle after a setup phase, with PSEL held
  a_setup_first :
  assert property (@(posedge bus.clk) disable iff (!rst_n) $rose(
      bus.penable
  ) |-> (bus.psel && $past(
      bus.psel
  ) && !$past(
      bus.penable
  )))
  else $error("APB: PENABLE without a setup phase");

  // Requester: address, direction, data and strobes stable from setup to completion
  a_stable :
  assert property (@(posedge bus.clk) disable iff (!rst_n)
      (bus.psel && bus.penable && !bus.pready) |=>
      ($stable(
      bus.paddr
  ) && $stable(
      bus.pwrite
  ) && $stable(
      bus.pwdata
  ) && $stable(
      bus.pstrb
  ) && bus.psel && bus.penable))
  else $error("APB: request changed during the access phase");

  // Completer: response known whenever the access phase is sampled
  a_ready_known :
  assert property (@(posedge bus.clk) disable iff (!rst_n) (bus.psel && bus.penable) |->
      !$isunknown(
      bus.pready
  ))
  else $error("APB: PREADY unknown in an access phase");

  a_resp_known :
  assert property (@(posedge bus.clk) disable iff (!rst_n) (bus.psel && bus.penable && bus.pready)
      |-> !$isunknown(
      bus.pslverr
  ) && (bus.pwrite || !$isunknown(
      bus.prdata
  )))
  else $error("APB: PSLVERR or PRDATA unknown at completion");

  a_out_known :
  assert property (@(posedge bus.clk) disable iff (!rst_n) !$isunknown({bus.pready, bus.pslverr}))
  else $error("APB: outputs unknown out of reset");
endmodule
