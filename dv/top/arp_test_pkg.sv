// Top-level tests, one class per included file, and the selection of a test by name.
package arp_test_pkg;
  import arp_tb_cfg_pkg::*;
  import arp_tb_reg_pkg::*;
  import arp_env_pkg::*;

  `include "arp_test_base.svh"
  `include "arp_test_reset.svh"
  `include "arp_test_onoff.svh"
  `include "arp_test_apb.svh"
  `include "arp_test_dep.svh"
  `include "arp_test_deny.svh"
  `include "arp_test_bridge.svh"
  `include "arp_test_timeout.svh"
  `include "arp_test_inrush.svh"
  `include "arp_test_clkgate.svh"
  `include "arp_test_random.svh"
  `include "arp_test_corner.svh"
  `include "arp_test_wake.svh"
  `include "arp_test_pairs.svh"
  `include "arp_test_presetn.svh"
  `include "arp_clkrst_tests.svh"
  // Forced release on running clocks and the gate latency over every setting (on the clock and
  // reset tests' base, and the clock-gate test's)
  `include "arp_test_clk_frel.svh"
  `include "arp_test_clkgate_lat.svh"
  `include "arp_power_tests.svh"
  `include "arp_pdt_tests.svh"
  `include "arp_sec_tests.svh"
  `include "arp_avs_gov_tests.svh"
  `include "arp_test_energy_tests.svh"
  `include "arp_test_cluster_tests.svh"
  `include "arp_test_mix_base.svh"
  `include "arp_test_mix_random.svh"
  `include "arp_test_wkup_tests.svh"
  `include "arp_test_sys_tests.svh"
  // Inrush target at the arbiter's grant rate (dynamic wake, system wake)
  `include "arp_test_inrush_rate.svh"
  `include "arp_test_sys_inrush_rate.svh"
  // Debug power requests during system sleep (on the system tests' base)
  `include "arp_test_dbg_sleep.svh"
  // Statistics unit and trace buffer (on the system tests' base)
  `include "arp_test_trace_tests.svh"
  // Tests written for mutants of the mutant table (some on the bases above)
  `include "arp_mut_tests.svh"
  // Full-queue stall bound and droop throttle (on the debug request tests' base)
  `include "arp_test_safe_tests.svh"
  // Clock frequency monitors (on the PLL, DVFS and thermal tests' base)
  `include "arp_test_clkmon_tests.svh"
  // Reads behind commands and the driver's PLL enable retry (on the bases above)
  `include "arp_order_tests.svh"

  // The test named by +TEST=<name>; null if there is none of that name.
  function automatic arp_test_base create_test(string name, arp_env env);
    case (name)
      "reset": begin
        arp_test_reset t;
        t = new(env);
        return t;
      end
      "onoff": begin
        arp_test_onoff t;
        t = new(env);
        return t;
      end
      "apb": begin
        arp_test_apb t;
        t = new(env);
        return t;
      end
      "dep": begin
        arp_test_dep t;
        t = new(env);
        return t;
      end
      "deny": begin
        arp_test_deny t;
        t = new(env);
        return t;
      end
      "bridge": begin
        arp_test_bridge t;
        t = new(env);
        return t;
      end
      "timeout": begin
        arp_test_timeout t;
        t = new(env);
        return t;
      end
      "inrush": begin
        arp_test_inrush t;
        t = new(env);
        return t;
      end
      "inrush_rate": begin
        arp_test_inrush_rate t_inrush_rate;
        t_inrush_rate = new(env, name);
        return t_inrush_rate;
      end
      "inrush_rate_b11": begin
        arp_test_inrush_rate t_inrush_rate_b11;
        t_inrush_rate_b11 = new(env, name, 11);
        return t_inrush_rate_b11;
      end
      "sys_inrush_rate": begin
        arp_test_sys_inrush_rate t_sys_inrush_rate;
        t_sys_inrush_rate = new(env, name);
        return t_sys_inrush_rate;
      end
      "clkgate": begin
        arp_test_clkgate t;
        t = new(env);
        return t;
      end
      "random": begin
        arp_test_random t;
        t = new(env);
        return t;
      end
      "corner": begin
        arp_test_corner t;
        t = new(env);
        return t;
      end
      "pairs": begin
        arp_test_pairs t_pairs;
        t_pairs = new(env);
        return t_pairs;
      end
      "presetn": begin
        arp_test_presetn t_presetn;
        t_presetn = new(env);
        return t_presetn;
      end
      "wake": begin
        arp_test_wake t_wake;
        t_wake = new(env);
        return t_wake;
      end
      "dbg_sleep": begin
        arp_test_dbg_sleep t_dbg_sleep;
        t_dbg_sleep = new(env, name);
        return t_dbg_sleep;
      end
      "clk_frel": begin
        arp_test_clk_frel t_clk_frel;
        t_clk_frel = new(env, "clk_frel");
        return t_clk_frel;
      end
      "clkgate_lat": begin
        arp_test_clkgate_lat t_clkgate_lat;
        t_clkgate_lat = new(env);
        return t_clkgate_lat;
      end
      "mix_random": begin
        arp_test_mix_random t_mix_random;
        t_mix_random = new(env, "mix_random");
        return t_mix_random;
      end
      default: begin
        arp_test_base t;
        t = create_power_test(name, env);
        if (t != null) return t;
        t = create_pdt_test(name, env);
        if (t != null) return t;
        t = create_mut_test(name, env);
        if (t != null) return t;
        t = create_sec_test(name, env);
        if (t != null) return t;
        t = create_avs_test(name, env);
        if (t != null) return t;
        t = create_energy_test(name, env);
        if (t != null) return t;
        t = create_cluster_test(name, env);
        if (t != null) return t;
        t = create_wkup_test(name, env);
        if (t != null) return t;
        t = create_sys_test(name, env);
        if (t != null) return t;
        t = create_obs_test(name, env);
        if (t != null) return t;
        t = create_safe_test(name, env);
        if (t != null) return t;
        t = create_clkmon_test(name, env);
        if (t != null) return t;
        t = create_order_test(name, env);
        if (t != null) return t;
        return create_clkrst_test(name, env);
      end
    endcase
  endfunction
endpackage
