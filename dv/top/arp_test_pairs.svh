// Mode-pair test: every domain makes each of the twelve mode pairs of the specification's step
// table (pairs through ON included) in one walk that uses each pair once: OFF -> MEM_RET ->
// FULL_RET -> ON -> OFF -> FULL_RET -> MEM_RET -> ON -> MEM_RET -> OFF -> ON -> FULL_RET -> OFF.
// All domains walk at once, up to a queue depth of requests written per domain at a time,
// expander mode for the first half and sequencer mode for the second. The scoreboard checks
// every transition against the step table and the model, status registers after every group;
// the test fails if a domain misses a pair.
class arp_test_pairs extends arp_test_base;
  function new(arp_env env);
    super.new(env, "pairs");
  endfunction

  task body();
    int walk[12] = '{1, 2, 3, 0, 2, 1, 3, 1, 0, 3, 2, 0};
    int i;
    setup_default();
    i = 0;
    while (i < 12) begin
      int n;
      for (int d = 0; d < NUM_PD; d++) begin
        env.wr(env.regs.pd_addr(d, PD_CTRL), 32'((i >= 6) << PD_CTRL_DIST_MODE));
      end
      // A group of up to QDEPTH requests per domain, written domain by domain
      n = (12 - i < QDEPTH) ? 12 - i : QDEPTH;
      if (i < 6 && i + n > 6) n = 6 - i;
      for (int d = 0; d < NUM_PD; d++) begin
        for (int k = 0; k < n; k++) req(d, walk[i+k]);
      end
      i += n;
      settle($sformatf("walk step %0d", i));
      env.check_status();
    end
    for (int d = 0; d < NUM_PD; d++) begin
      for (int f = 0; f < 4; f++) begin
        for (int t = 0; t < 4; t++) begin
          if (f == t) continue;
          check(env.cov.pair_hits[d][f][t] > 0, $sformatf(
                "PD%0d: %s -> %s not seen",
                d,
                arp_dom_record::mode_name(
                    f
                ),
                arp_dom_record::mode_name(
                    t
                )
                ));
        end
      end
    end
  endtask
endclass
