// Energy counter and budget throttling tests at the top level, with the energy unit's reference
// model (dv/env) and the PLL, DVFS and thermal checker. One class per included file; a test name
// carries the configuration (energy_<test>_phone, energy_<test>_bringup) and must match the
// configuration compiled in.
`include "arp_test_energy_base.svh"
`include "arp_test_energy_count.svh"
`include "arp_test_energy_throttle.svh"
`include "arp_test_energy_first.svh"
`include "arp_test_energy_gov.svh"
`include "arp_test_energy_random.svh"
`include "arp_test_energy_sat.svh"

// The test named name; null for any other name or for the name of the other configuration.
function automatic arp_test_base create_energy_test(string name, arp_env env);
  arp_test_energy_count    t_count;
  arp_test_energy_throttle t_throttle;
  arp_test_energy_first    t_first;
  arp_test_energy_gov      t_gov;
  arp_test_energy_random   t_random;
  arp_test_energy_sat      t_sat;
  string                   base;
  string                   sfx;
  sfx = {"_", CFG_NAME};
  if (name.len() <= sfx.len() + 7 || name.substr(
          0, 6
      ) != "energy_" || name.substr(
          name.len() - sfx.len(), name.len() - 1
      ) != sfx) begin
    return null;
  end
  base = name.substr(7, name.len() - sfx.len() - 1);
  case (base)
    "count": begin
      t_count = new(env, name);
      return t_count;
    end
    "throttle": begin
      t_throttle = new(env, name);
      return t_throttle;
    end
    "first": begin
      t_first = new(env, name);
      return t_first;
    end
    "gov": begin
      t_gov = new(env, name);
      return t_gov;
    end
    "random": begin
      t_random = new(env, name);
      return t_random;
    end
    "sat": begin
      t_sat = new(env, name);
      return t_sat;
    end
    default: return null;
  endcase
endfunction
