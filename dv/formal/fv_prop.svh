// Property macros of the formal wrappers.
// Function : one clocked expression per property, so that the formal flow (FORMAL defined) reads
//            it and Verilator runs the same property as concurrent SVA in the unit benches.
//   FV_ASSERT(name, expr, clk, rst_n)  property of the block; formal assert, simulation assert
//   FV_ASSUME(name, expr, clk, rst_n)  environment rule of the specification; formal assume,
//                                      in simulation an assertion on the bench's stimulus
//   FV_ASSUME_IN_RESET(...)            environment rule that holds while rst_n is low
//   FV_COVER(name, expr, clk, rst_n)   reachability; formal cover, in simulation a hit count
//                                      that fails the run at its end if never hit
//   FV_LEMMA(name, expr, clk, rst_n)   proof lemma of a multiclock model: formal an immediate
//                                      assertion in every step of the model (in reset too),
//                                      simulation an assertion at the edges of clk
//   FV_RESET_FIRST(clk, rst_n)         formal only: the first cycle is in reset
// Every property is disabled in reset; a cover counts only out of reset.
`ifndef FV_PROP_SVH
`define FV_PROP_SVH

`ifdef FORMAL
`define FV_ASSERT(name, expr, clk, rst_n) \
    name: assert property (@(posedge clk) (!(rst_n) || (expr)));
`define FV_ASSUME(name, expr, clk, rst_n) \
    name: assume property (@(posedge clk) (!(rst_n) || (expr)));
`define FV_ASSUME_IN_RESET(name, expr, clk, rst_n) \
    name: assume property (@(posedge clk) ((rst_n) || (expr)));
`define FV_COVER(name, expr, clk, rst_n) \
    name: cover property (@(posedge clk) ((rst_n) && (expr)));
`define FV_LEMMA(name, expr, clk, rst_n) \
    always_comb name: assert (expr);
`else
// No property is evaluated in the initialization time step (random initial flop values).
`define FV_ASSERT(name, expr, clk, rst_n) \
    name: assert property (@(posedge clk) (!(rst_n) || $time == 0 || (expr))) \
      else $error("property %s failed in %m", `"name`");
`define FV_ASSUME(name, expr, clk, rst_n) \
    name: assert property (@(posedge clk) (!(rst_n) || $time == 0 || (expr))) \
      else $error("environment rule %s broken by the bench in %m", `"name`");
`define FV_ASSUME_IN_RESET(name, expr, clk, rst_n) \
    name: assert property (@(posedge clk) ((rst_n) || $time == 0 || (expr))) \
      else $error("environment rule %s broken by the bench in %m", `"name`");
`define FV_LEMMA(name, expr, clk, rst_n) \
    name: assert property (@(posedge clk) (!(rst_n) || $time == 0 || (expr))) \
      else $error("lemma %s failed in %m", `"name`");
`define FV_COVER(name, expr, clk, rst_n) \
    int unsigned name``_hits = 0; \
    always @(posedge clk) if ((rst_n) && $time != 0 && (expr)) name``_hits <= name``_hits + 1; \
    final begin \
      if (name``_hits == 0) $error("cover %s never hit in %m", `"name`"); \
      else $display("cover %s: %0d hits in %m", `"name`", name``_hits); \
    end
`endif

// Formal only: the model starts in reset (the first cycle has rst_n low); later resets are free.
`ifdef FORMAL
`define FV_RESET_FIRST(clk, rst_n) \
    logic fv_started_q = 1'b0; \
    always_ff @(posedge clk) fv_started_q <= 1'b1; \
    m_reset_first: assume property (@(posedge clk) (fv_started_q || !(rst_n)));
`else
`define FV_RESET_FIRST(clk, rst_n)
`endif

`endif
