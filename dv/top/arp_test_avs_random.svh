// Random mix on a fixed seed (+seed): DVFS domain 0 with AVS enabled throughout and the governor
// enabled, every sensor warm so the warm cap applies, then phases of 300 to 1500 cycles, each
// one of: a DVFS_REQ write (ignored while the governor is selected), the governor selected or
// deselected (jump mode at random), the busy inputs at 0, 50 or 100 percent from the next
// window, new monitor skews (slow or fast silicon: the loop steps), a new warm cap. The AVS,
// governor, DVFS and thermal reference models check every cycle; at the end the governor is
// deselected and the loop switched off, and every register of the units is compared.
class arp_test_avs_random extends arp_test_gov_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task pdt_body();
    int unsigned k;
    int unsigned n_ph;
    int          skews[3];
    int unsigned duty [3];
    k                   = 0;
    skews               = '{-60, 0, 60};
    duty                = '{0, 50, 100};
    n_ph                = 14;
    env.watchdog_cycles = 400000;
    avs_start();
    gov_setup(k);
    rosc_skew(k, 0, 20);
    avs_points(k);
    avs_timing(k, 4, 300);
    avs_ctrl(k, 1'b1);
    therm_setup(all_sensors(), 0, 40, 400, 550, 500, 600, 1000);
    gov_hyst(k, 1, 2);
    gov_ctrl(k, 1'b1, 1'b0, 1'b0, 0);
    for (int ph = 0; ph < n_ph; ph++) begin
      int unsigned what;
      what = $urandom_range(4, 0);
      case (what)
        0: begin
          int unsigned i;
          i = $urandom_range(NUM_OPP - 1, 0);
          $display("RANDOM %s phase %0d: DVFS_REQ %0d%s", name, ph, i, gov.sel(k
                   ) ? " (ignored)" : "");
          sw_req(k, i);
        end
        1: begin
          bit s;
          bit j;
          s = $urandom_range(1, 0);
          j = $urandom_range(1, 0);
          $display("RANDOM %s phase %0d: governor select %0b jump %0b", name, ph, s, j);
          gov_ctrl(k, 1'b1, s, j, 0);
        end
        2: begin
          int unsigned d;
          d = duty[$urandom_range(2, 0)];
          $display("RANDOM %s phase %0d: busy %0d %%", name, ph, d);
          busy_next(k, d);
        end
        3: begin
          int s;
          s = skews[$urandom_range(2, 0)];
          $display("RANDOM %s phase %0d: monitor skew %0d", name, ph, s);
          rosc_skew(k, s, s + 20);
        end
        default: begin
          int unsigned c;
          c = $urandom_range(NUM_OPP - 1, 1);
          $display("RANDOM %s phase %0d: warm cap %0d", name, ph, c);
          th_cap(k, c, NUM_OPP / 4);
        end
      endcase
      env.wait_cycles($urandom_range(1500, 300));
    end
    gov_ctrl(k, 1'b1, 1'b0, 1'b0, 0);
    avs_ctrl(k, 1'b0);
    wait_avs_state(k, arp_avs_ref::S_OFF, 6000, "loop off");
    wait_dvfs(k, 6000, "settled at the end");
    check_avs(k, "end");
    check_gov(k, "end");
    check_irq("end");
    check(avs.n_rounds[k] > 0 && gov.n_windows[k] > 0, "no AVS round or governor window");
    avs_finish();
  endtask
endclass
