// PLL manager, DVFS controller and thermal manager tests at the top level, with their reference
// models and checker (dv/env). One class per included file; a test name carries the
// configuration (pdt_<test>_phone, pdt_<test>_bringup) and must match the configuration compiled
// in.
`include "arp_pdt_regs.svh"
`include "arp_pll_ref.svh"
`include "arp_dvfs_ref.svh"
`include "arp_therm_ref.svh"
`include "arp_pdt_irq_src.svh"
`include "arp_pdt_freeze.svh"
`include "arp_pdt_clk_check.svh"
`include "arp_pdt_checker.svh"
`include "arp_pdt_base.svh"
`include "arp_avs_opp_src.svh"
`include "arp_avs_ctl.svh"
`include "arp_test_pll_lock.svh"
`include "arp_test_pll_timeout.svh"
`include "arp_test_pll_loss.svh"
`include "arp_test_pll_mux.svh"
`include "arp_test_dvfs_updown.svh"
`include "arp_test_dvfs_coalesce.svh"
`include "arp_test_dvfs_fault.svh"
`include "arp_test_dvfs_pll.svh"
`include "arp_test_dvfs_meas.svh"
`include "arp_test_therm_avg.svh"
`include "arp_test_therm_levels.svh"
`include "arp_test_therm_caps.svh"
`include "arp_test_therm_timeout.svh"
`include "arp_test_emerg.svh"
`include "arp_test_emerg_timeout.svh"
`include "arp_test_emerg_vraise.svh"
`include "arp_test_pdt_random.svh"
`include "arp_test_pll_stuck.svh"
`include "arp_test_dvfs_vcode.svh"
`include "arp_test_dvfs_pll_idle.svh"
`include "arp_test_dvfs_pll_loss.svh"
`include "arp_test_emerg_fault.svh"
`include "arp_test_emerg_dvfs_timeout.svh"
`include "arp_test_emerg_vraise_sensor.svh"
`include "arp_test_emerg_freeze.svh"

// The test named name; null for any other name or for the name of the other configuration.
function automatic arp_test_base create_pdt_test(string name, arp_env env);
  arp_test_pll_lock      t_pll_lock;
  arp_test_pll_timeout   t_pll_timeout;
  arp_test_pll_loss      t_pll_loss;
  arp_test_pll_mux       t_pll_mux;
  arp_test_dvfs_updown   t_dvfs_updown;
  arp_test_dvfs_coalesce t_dvfs_coalesce;
  arp_test_dvfs_fault    t_dvfs_fault;
  arp_test_dvfs_pll      t_dvfs_pll;
  arp_test_dvfs_meas     t_dvfs_meas;
  arp_test_therm_avg     t_therm_avg;
  arp_test_therm_levels  t_therm_levels;
  arp_test_therm_caps    t_therm_caps;
  arp_test_therm_timeout t_therm_timeout;
  arp_test_emerg         t_emerg;
  arp_test_emerg_timeout t_emerg_timeout;
  arp_test_emerg_vraise  t_emerg_vraise;
  arp_test_pdt_random    t_pdt_random;
  string                 base;
  string                 sfx;
  sfx = {"_", CFG_NAME};
  if (name.len() <= sfx.len() + 4 || name.substr(
          0, 3
      ) != "pdt_" || name.substr(
          name.len() - sfx.len(), name.len() - 1
      ) != sfx) begin
    return null;
  end
  base = name.substr(4, name.len() - sfx.len() - 1);
  case (base)
    "pll_lock": begin
      t_pll_lock = new(env, name);
      return t_pll_lock;
    end
    "pll_timeout": begin
      t_pll_timeout = new(env, name);
      return t_pll_timeout;
    end
    "pll_loss": begin
      t_pll_loss = new(env, name);
      return t_pll_loss;
    end
    "pll_mux": begin
      t_pll_mux = new(env, name);
      return t_pll_mux;
    end
    "dvfs_updown": begin
      t_dvfs_updown = new(env, name);
      return t_dvfs_updown;
    end
    "dvfs_coalesce": begin
      t_dvfs_coalesce = new(env, name);
      return t_dvfs_coalesce;
    end
    "dvfs_fault": begin
      t_dvfs_fault = new(env, name);
      return t_dvfs_fault;
    end
    "dvfs_pll": begin
      t_dvfs_pll = new(env, name);
      return t_dvfs_pll;
    end
    "dvfs_meas": begin
      t_dvfs_meas = new(env, name);
      return t_dvfs_meas;
    end
    "therm_avg": begin
      t_therm_avg = new(env, name);
      return t_therm_avg;
    end
    "therm_levels": begin
      t_therm_levels = new(env, name);
      return t_therm_levels;
    end
    "therm_caps": begin
      t_therm_caps = new(env, name);
      return t_therm_caps;
    end
    "therm_timeout": begin
      t_therm_timeout = new(env, name);
      return t_therm_timeout;
    end
    "emerg": begin
      t_emerg = new(env, name);
      return t_emerg;
    end
    "emerg_timeout": begin
      t_emerg_timeout = new(env, name);
      return t_emerg_timeout;
    end
    "emerg_vraise": begin
      t_emerg_vraise = new(env, name);
      return t_emerg_vraise;
    end
    "random": begin
      t_pdt_random = new(env, name);
      return t_pdt_random;
    end
    "pll_stuck": begin
      arp_test_pll_stuck t;
      t = new(env, name);
      return t;
    end
    "dvfs_vcode": begin
      arp_test_dvfs_vcode t;
      t = new(env, name);
      return t;
    end
    "dvfs_pll_idle": begin
      arp_test_dvfs_pll_idle t;
      t = new(env, name);
      return t;
    end
    "dvfs_pll_loss": begin
      arp_test_dvfs_pll_loss t;
      t = new(env, name);
      return t;
    end
    "emerg_fault": begin
      arp_test_emerg_fault t;
      t = new(env, name);
      return t;
    end
    "emerg_dvfs_timeout": begin
      arp_test_emerg_dvfs_timeout t;
      t = new(env, name);
      return t;
    end
    "emerg_vraise_sensor": begin
      arp_test_emerg_vraise_sensor t;
      t = new(env, name);
      return t;
    end
    "emerg_freeze": begin
      arp_test_emerg_freeze t;
      t = new(env, name);
      return t;
    end
    default: return null;
  endcase
endfunction
