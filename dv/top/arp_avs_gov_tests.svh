// AVS and governor tests at the top level (see the AVS and governor test plan), one class per
// included file, with their bases. A test name carries the configuration (avs_<test>_phone,
// gov_<test>_bringup) and must match the one compiled in.
`include "arp_test_avs_base.svh"
`include "arp_test_gov_base.svh"
`include "arp_test_avs_conv.svh"
`include "arp_test_avs_bound.svh"
`include "arp_test_avs_timeout.svh"
`include "arp_test_avs_fail.svh"
`include "arp_test_avs_abandon.svh"
`include "arp_test_avs_upstep.svh"
`include "arp_test_avs_susp.svh"
`include "arp_test_avs_opp.svh"
`include "arp_test_avs_random.svh"
`include "arp_test_gov_up.svh"
`include "arp_test_gov_hyst.svh"
`include "arp_test_gov_minmax.svh"
`include "arp_test_gov_sw.svh"
`include "arp_test_gov_therm.svh"

// The test named name; null for any other name or for the other configuration's.
function automatic arp_test_base create_avs_test(string name, arp_env env);
  arp_test_avs_conv    t_conv;
  arp_test_avs_bound   t_bound;
  arp_test_avs_timeout t_timeout;
  arp_test_avs_fail    t_fail;
  arp_test_avs_abandon t_abandon;
  arp_test_avs_upstep  t_upstep;
  arp_test_avs_susp    t_susp;
  arp_test_avs_opp     t_opp;
  arp_test_avs_random  t_random;
  arp_test_gov_up      t_gup;
  arp_test_gov_hyst    t_ghyst;
  arp_test_gov_minmax  t_gminmax;
  arp_test_gov_sw      t_gsw;
  arp_test_gov_therm   t_gtherm;
  string               base;
  string               sfx;
  sfx = {"_", CFG_NAME};
  if (name.len() <= sfx.len() + 4 || !(name.substr(
          0, 3
      ) inside {"avs_", "gov_"}) || name.substr(
          name.len() - sfx.len(), name.len() - 1
      ) != sfx) begin
    return null;
  end
  base = name.substr(0, name.len() - sfx.len() - 1);
  case (base)
    "avs_conv": begin
      t_conv = new(env, name);
      return t_conv;
    end
    "avs_bound": begin
      t_bound = new(env, name);
      return t_bound;
    end
    "avs_timeout": begin
      t_timeout = new(env, name);
      return t_timeout;
    end
    "avs_fail": begin
      t_fail = new(env, name);
      return t_fail;
    end
    "avs_abandon": begin
      t_abandon = new(env, name);
      return t_abandon;
    end
    "avs_upstep": begin
      t_upstep = new(env, name);
      return t_upstep;
    end
    "avs_susp": begin
      t_susp = new(env, name);
      return t_susp;
    end
    "avs_opp": begin
      t_opp = new(env, name);
      return t_opp;
    end
    "avs_random": begin
      t_random = new(env, name);
      return t_random;
    end
    "gov_up": begin
      t_gup = new(env, name);
      return t_gup;
    end
    "gov_hyst": begin
      t_ghyst = new(env, name);
      return t_ghyst;
    end
    "gov_minmax": begin
      t_gminmax = new(env, name);
      return t_gminmax;
    end
    "gov_sw": begin
      t_gsw = new(env, name);
      return t_gsw;
    end
    "gov_therm": begin
      t_gtherm = new(env, name);
      return t_gtherm;
    end
    default: return null;
  endcase
endfunction
