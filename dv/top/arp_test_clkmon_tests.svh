// Top-level tests of the clock frequency monitors (on the PLL, DVFS and thermal tests' base),
// their reference model, one class per included file, and their selection by name.
`include "arp_cm_model.svh"
`include "arp_test_clkmon_base.svh"
`include "arp_test_clkmon_run.svh"
`include "arp_test_clkmon_limits.svh"
`include "arp_test_clkmon_fb.svh"
`include "arp_test_clkmon_stop.svh"
`include "arp_test_clkmon_mux.svh"
`include "arp_test_clkmon_ref.svh"
`include "arp_test_clkmon_judge.svh"
`include "arp_test_clkmon_regs.svh"

// The clock monitor test named name; null for any other name.
function automatic arp_test_base create_clkmon_test(string name, arp_env env);
  arp_test_clkmon_run    t_run;
  arp_test_clkmon_limits t_limits;
  arp_test_clkmon_fb     t_fb;
  arp_test_clkmon_stop   t_stop;
  arp_test_clkmon_mux    t_mux;
  arp_test_clkmon_ref    t_ref;
  arp_test_clkmon_judge  t_judge;
  arp_test_clkmon_regs   t_regs;
  case (name)
    "clkmon_run": begin
      t_run = new(env, name);
      return t_run;
    end
    "clkmon_limits": begin
      t_limits = new(env, name);
      return t_limits;
    end
    "clkmon_fb": begin
      t_fb = new(env, name);
      return t_fb;
    end
    "clkmon_stop": begin
      t_stop = new(env, name);
      return t_stop;
    end
    "clkmon_mux": begin
      t_mux = new(env, name);
      return t_mux;
    end
    "clkmon_ref": begin
      t_ref = new(env, name);
      return t_ref;
    end
    "clkmon_judge": begin
      t_judge = new(env, name);
      return t_judge;
    end
    "clkmon_regs": begin
      t_regs = new(env, name);
      return t_regs;
    end
    default: return null;
  endcase
endfunction
