// Thresholds crossed up and down through their bands (specification: thermal manager, levels):
// one sample per average; a trace of temperatures climbs through warm and hot and back, with
// values on and next to each band edge. After each sample the level, the status and the enter /
// leave events are compared with the model and the events are cleared, so a flag that chatters
// at a band edge shows as an unexpected event. A band at or above its threshold keeps the flag.
class arp_test_therm_levels extends arp_pdt_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task one(int v, string what);
    logic [31:0] r0;
    bit          ok;
    env.drv.ts[0].trace.push_back(v);
    wait_avgs(0, 1, 1000, what);
    env.wait_cycles(8);
    check_ts(0, $sformatf("%s (%0d)", what, v));
    chk.th_read(chk.TH_EVT0_IDX, chk.regs.th_addr(arp_pdt_regs::TH_EVT0), r0, ok);
    if (ok) begin
      check(r0 == chk.therm.evt0, $sformatf(
            "%s (%0d): TH_EVT0 0x%08h, expected 0x%08h", what, v, r0, chk.therm.evt0));
    end
    th_evt_clear(32'hFFFF_FFFF, 32'h0000_FFFF);
  endtask

  task pdt_body();
    int tr[$];
    // Sensor 0 only, long period so each sample is checked before the next
    therm_setup(8'h01, 0, 400, 300, 300, 500, 600, 1000);
    ts_hyst(0, 20, 30, 16);
    // warm 500 band 20: enter at 500, leave below 480; hot 600 band 30: leave below 570
    tr = '{
        480,
        499,
        500,
        490,
        481,
        480,
        479,
        499,
        500,
        599,
        600,
        571,
        570,
        569,
        600,
        540,
        520,
        481,
        479,
        480,
        499,
        700,
        300
    };
    foreach (tr[i]) one(tr[i], $sformatf("sample %0d", i));
    // A band at or above the threshold keeps the flag set
    ts_thr(0, 40, 600, 1000);
    ts_hyst(0, 40, 30, 16);
    one(50, "band equal to the threshold, enter");
    one(0, "band equal to the threshold, stays");
    chk.check_regs("end of trace");
  endtask
endclass
