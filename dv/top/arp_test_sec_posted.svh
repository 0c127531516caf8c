// Posted non-secure writes (specification: register section, "Security split", response on APB;
// the requirements' APB target): bursts of back-to-back posted writes from the non-secure world,
// no idle cycle between transfers, every one completing with no wait state and no PSLVERR while
// the queues have room: policy requests to non-secure domains (at most a queue depth each),
// configuration writes of non-secure domains, writes the split ignores (registers of secure
// domains, secure-only registers, policy requests to secure domains, the attribute registers),
// W1C writes of split registers with ones in secure fields, and IRQ_RAW and IRQ_EN of the
// non-secure bank; with ERR_EN clear and set; mixed with secure posted writes in a second burst.
// The requests that were taken run (the model checks every transition), the ignored ones do not,
// and the violation record counts the ignored writes that are violations.
class arp_test_sec_posted extends arp_test_sec_base;
  function new(arp_env env);
    super.new(env, "sec_posted");
  endfunction

  task burst(bit mixed, string when);
    arp_apb_txn         t;
    logic        [15:0] a   [     $];
    logic        [31:0] v   [     $];
    bit                 w   [     $];
    int unsigned        nreq[NUM_PD];
    foreach (nreq[d]) nreq[d] = 0;
    for (int n = 0; n < 96; n++) begin
      int unsigned        d;
      int                 sel;
      logic        [15:0] x;
      d   = $urandom_range(NUM_PD - 1, 0);
      sel = $urandom_range(9, 0);
      case (sel)
        0, 1: begin
          if (nreq[d] >= QDEPTH) continue;
          nreq[d]++;
          x = env.regs.pd_addr(d, PD_REQ);
          a.push_back(x);
          v.push_back(32'($urandom_range(3, 0)));
        end
        2: begin
          a.push_back(env.regs.pd_addr(d, PD_DLY0 + 4 * $urandom_range(3, 0)));
          v.push_back($urandom() & 32'h0303_0303);
        end
        3: begin
          a.push_back(env.regs.pd_addr(d, PD_WAKE_MASK));
          v.push_back($urandom());
        end
        4: begin
          a.push_back(env.regs.pd_addr(d, PD_WEIGHT));
          v.push_back($urandom());
        end
        5: begin
          a.push_back(REG_INRUSH_BUDGET);
          v.push_back(32'h3FF);
        end
        6: begin
          a.push_back(sec_reg(SEC_PD_NS));
          v.push_back($urandom());
        end
        7: begin
          a.push_back(REG_PD_DONE);
          v.push_back($urandom());
        end
        8: begin
          a.push_back(REG_IRQ_RAW);
          v.push_back($urandom());
        end
        default: begin
          a.push_back(REG_IRQ_EN);
          v.push_back($urandom());
        end
      endcase
    end
    foreach (a[i]) w.push_back(mixed ? $urandom_range(1, 0) : 1'b1);
    foreach (a[i]) begin
      // A secure policy request in the mixed burst also counts against its queue
      env.write(a[i], v[i], 4'hF, 0, t, w[i]);
      check(t.waits == 0 && !t.err, $sformatf(
            "%s: %s posted write %0d to 0x%04h: %0d wait states, PSLVERR %0b",
            when,
            w[i] ? "non-secure" : "secure",
            i,
            a[i],
            t.waits,
            t.err
            ));
    end
    settle(when);
    env.check_status();
    check_viol(when);
    irq_regs();
    lines(when);
  endtask

  task sec_body();
    logic [31:0] m;
    setup_default();
    env.wr(REG_IRQ_RAW, 32'hFFFF_FFFF);
    // Half the domains non-secure
    m = '0;
    for (int d = 0; d < NUM_PD; d += 2) m[d] = 1'b1;
    set_attrs(m, 32'h0, 32'h0);
    env.wr(REG_IRQ_EN, 32'hFFFF_FFFF);
    env.wr(REG_IRQ_EN, 32'hFFFF_FFFF, 4'hF, 1'b1);
    for (int e = 0; e < 2; e++) begin
      err_en(e[0]);
      burst(1'b0, $sformatf("non-secure burst, ERR_EN %0d", e));
      burst(1'b1, $sformatf("mixed burst, ERR_EN %0d", e));
    end
  endtask
endclass
