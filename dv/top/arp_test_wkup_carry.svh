// Wake-up timer, timestamp reads across a carry of the low word (specification: wake-up timer,
// timestamp, consistent read; the unit bench's method: 2^32 cycles cannot be simulated, so the
// test bench writes the counter just below a carry and it counts on from there). Over a sweep of
// jump points 4 to 43 cycles below the carry, a LO / HI pair of each world is read right after
// the jump: the LO read's strobe falls before the carry, in the cycle after it (the high half
// lagging by the registered carry) or after it, and the pair is the timestamp of the LO read's
// cycle in every case (checked at the port and at APB by the model, and here against the jump's
// high word); the secure and non-secure pairs are read interleaved (each keeps its own snapshot).
// Then a one-shot comparator whose value lies just past a carry matches in t_V + 2. The test
// fails unless a LO read landed in the cycle after a carry and a pair was read across one. Cycle
// budget: about 60 cycles per jump point, 1,000 for the comparator.
class arp_test_wkup_carry extends arp_test_wkup_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task body();
    logic   [31:0] hi;
    logic   [63:0] j;
    logic   [63:0] ts;
    logic   [63:0] ts_ns;
    logic   [31:0] lo_s;
    logic   [31:0] lo_ns;
    logic   [31:0] hi_s;
    logic   [31:0] hi_ns;
    logic   [63:0] v;
    longint        tv;
    wkdv_setup();
    hi = $urandom_range(1, 32'h7FFF_FFFF);
    for (int k = 4; k < 44; k++) begin
      j = {hi, 32'hFFFF_FFFF - 32'(k - 1)};
      jump(j);
      if (k % 2 == 0) begin
        read_ts(1'b0, ts);
        check(ts[63:32] == ((ts[31:0] < 32'h1000) ? hi + 1 : hi), $sformatf(
              "jump 0x%016h: pair read 0x%016h, high word not the one of the LO read's cycle", j, ts
              ));
      end else begin
        // Interleaved pairs of both worlds, each world reading its own pair
        wk_read(WkBase + WkTsLo, lo_s);
        wk_read(WkBase + WkTsNsLo, lo_ns, 1'b1);
        wk_read(WkBase + WkTsHi, hi_s);
        wk_read(WkBase + WkTsNsHi, hi_ns, 1'b1);
        check(
            hi_s == ((lo_s < 32'h1000) ? hi + 1 : hi) &&
              hi_ns == ((lo_ns < 32'h1000) ? hi + 1 : hi),
            $sformatf(
            "jump 0x%016h: secure pair 0x%08h_%08h, non-secure pair 0x%08h_%08h",
            j,
            hi_s,
            lo_s,
            hi_ns,
            lo_ns
            ));
      end
    end
    check(wk.c_carry_read > 0, "no LO read fell in the cycle after a carry");
    check(wk.c_carry_pair > 0, "no pair was read across a carry");
    // A one-shot comparator just past a carry
    jump({hi, 32'hFFFF_FC00});
    v = {hi + 32'd1, 32'h0000_0003};
    program_cmp(0, v, 1'b0, 32'h0, 32'h0);
    tv = wk.cycle_of(v);
    wait_matches(0, 1, 1200, "match of a value just past a carry");
    check(wk.first_match_t[0] == tv + MatchLag, $sformatf(
          "value past the carry: match in cycle %0d, expected t_V + 2 = %0d",
          wk.first_match_t[0],
          tv + MatchLag
          ));
    $display("WKUP CARRY %s: %0d LO reads in the cycle after a carry, %0d pairs across one", name,
             wk.c_carry_read, wk.c_carry_pair);
    wkdv_finish();
  endtask
endclass
