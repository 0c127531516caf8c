// Clock monitor limits at the edge of the range (specification: clock frequency monitors, rule 4:
// both limits inclusive in range): PLL NUM_PLL - 1 locked at its own frequency, its monitor with
// window 256 and RUN 1. The limits are moved around the count the monitor reports (the model
// takes it from the status and checks it against the edges of the test bench's clock) so that
// judged windows fall with the count equal to CM_LOW and to CM_HIGH (in range, no fault), one
// below CM_LOW and one above CM_HIGH (out of range, a range fault). Each of the four cases must be
// met; every decision's range flag and fault are the model's, from the limits of its decision
// cycle.
class arp_test_clkmon_limits extends arp_test_clkmon_base;
  localparam int unsigned W = 256;

  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task set_limits(int unsigned p, int unsigned lo, int unsigned hi);
    cm_wr(p, arp_cm_model::O_LOW, 32'(lo));
    cm_wr(p, arp_cm_model::O_HIGH, 32'(hi));
  endtask

  task cm_body();
    int unsigned p;
    int unsigned c;
    int unsigned it;
    p = NUM_PLL - 1;
    pll_timing(1024, 4, 2, 2);
    pll_start(p, 8'h21, "start");
    cm_nominal(p, W, 1);
    wait_dec(p, 5, "nominal");
    check(cm.n_range[p] == 0, "a range fault at the nominal limits");
    for (it = 0; it < 24; it++) begin
      if (cm.n_at_low[p] != 0 && cm.n_at_high[p] != 0 && cm.n_below_low[p] != 0 &&
          cm.n_above_high[p] != 0)
        break;
      c = cm.last_n[p];
      if (cm.n_at_low[p] == 0 || cm.n_at_high[p] == 0) begin
        // The count on both limits: in range
        if (c < cm.low[p]) set_limits(p, c, c);
        else begin
          cm_wr(p, arp_cm_model::O_HIGH, 32'(c));
          cm_wr(p, arp_cm_model::O_LOW, 32'(c));
        end
      end else if (cm.n_below_low[p] == 0) begin
        // One below the low limit
        cm_wr(p, arp_cm_model::O_HIGH, 32'(c + 1));
        cm_wr(p, arp_cm_model::O_LOW, 32'(c + 1));
      end else begin
        // One above the high limit
        cm_wr(p, arp_cm_model::O_LOW, 32'(c - 1));
        cm_wr(p, arp_cm_model::O_HIGH, 32'(c - 1));
      end
      wait_dec(p, 2, $sformatf("limits around the count %0d", c));
    end
    $display("CM LIMITS %s: count at CM_LOW %0d, at CM_HIGH %0d, CM_LOW - 1 %0d, CM_HIGH + 1 %0d",
             name, cm.n_at_low[p], cm.n_at_high[p], cm.n_below_low[p], cm.n_above_high[p]);
    check(cm.n_at_low[p] != 0, "no judged window with the count at CM_LOW");
    check(cm.n_at_high[p] != 0, "no judged window with the count at CM_HIGH");
    check(cm.n_below_low[p] != 0, "no judged window with the count one below CM_LOW");
    check(cm.n_above_high[p] != 0, "no judged window with the count one above CM_HIGH");
    check(cm.n_range[p] != 0, "no range fault with the count outside the limits");
    check(cm.n_cnt_chk[p] >= 4, $sformatf(
          "%0d counts checked against the edges, expected 4 or more", cm.n_cnt_chk[p]));
    cm_check(p, arp_cm_model::O_LOW, "end");
    cm_check(p, arp_cm_model::O_HIGH, "end");
    cm_check(p, arp_cm_model::O_STATUS, "end");
    cm_disable(p);
  endtask
endclass
