// Arroyo-PMU assertion macros.
// Function : one place that decides how assertions are written, so that every module's checks
//            run in simulation (Verilator --assert), drop out of synthesis (SYNTHESIS defined) and,
//            for the single-expression form, are also read by the formal flow (FORMAL defined).
// Latency  : none.
// Handshake: none.
//   ARP_ASSERT(name, prop, clk, rst_n)       concurrent property, disabled in reset; simulation
//   ARP_ASSERT_EXPR(name, expr, clk, rst_n)  clocked assertion of one expression; simulation and
//                                            formal (the form the formal flow reads)
//   ARP_ASSUME_EXPR(name, expr, clk, rst_n)  clocked assumption of one expression; formal only
//   ARP_ASSERT_KNOWN(name, sig, clk, rst_n)  no X or Z on sig out of reset; simulation
//   ARP_COVER(name, expr, clk, rst_n)        cover point of one expression out of reset;
//                                            simulation (counted with --coverage-user) and formal
//   ARP_CHECKERS                             defined in simulation and formal: guards the
//                                            registers that only assertions read
//   ARP_ONEHOT0(x)                           at most one bit of x set ($onehot0, which the
//                                            formal front end lacks)
`ifndef ARP_ASSERT_SVH
`define ARP_ASSERT_SVH

// FORMAL is tested first: the formal flow's reader also defines SYNTHESIS. In simulation no
// assertion is evaluated in the initialization time step, where flops still hold their random
// initial values and reset has not yet reached them.
`define ARP_ONEHOT0(x) (((x) & ((x) - 1'b1)) == '0)

`ifdef FORMAL
`define ARP_CHECKERS
`define ARP_ASSERT(name, prop, clk, rst_n)
`define ARP_ASSERT_EXPR(name, expr, clk, rst_n) \
    name: assert property (@(posedge clk) (!(rst_n) || (expr)));
`define ARP_ASSUME_EXPR(name, expr, clk, rst_n) \
    name: assume property (@(posedge clk) (!(rst_n) || (expr)));
`define ARP_ASSERT_KNOWN(name, sig, clk, rst_n)
`define ARP_COVER(name, expr, clk, rst_n) \
    name: cover property (@(posedge clk) ((rst_n) && (expr)));
`elsif SYNTHESIS
`define ARP_ASSERT(name, prop, clk, rst_n)
`define ARP_ASSERT_EXPR(name, expr, clk, rst_n)
`define ARP_ASSUME_EXPR(name, expr, clk, rst_n)
`define ARP_ASSERT_KNOWN(name, sig, clk, rst_n)
`define ARP_COVER(name, expr, clk, rst_n)
`else
`define ARP_CHECKERS
`define ARP_ASSERT(name, prop, clk, rst_n) \
    name: assert property (@(posedge clk) disable iff (!(rst_n) || $time == 0) prop) \
      else $error("assertion %s failed in %m", `"name`");
`define ARP_ASSERT_EXPR(name, expr, clk, rst_n) \
    name: assert property (@(posedge clk) (!(rst_n) || $time == 0 || (expr))) \
      else $error("assertion %s failed in %m", `"name`");
`define ARP_ASSUME_EXPR(name, expr, clk, rst_n)
`define ARP_ASSERT_KNOWN(name, sig, clk, rst_n) \
    name: assert property (@(posedge clk) disable iff (!(rst_n) || $time == 0) !$isunknown(sig)) \
      else $error("assertion %s failed in %m", `"name`");
`define ARP_COVER(name, expr, clk, rst_n) \
    name: cover property (@(posedge clk) disable iff (!(rst_n) || $time == 0) (expr));
`endif

`endif
