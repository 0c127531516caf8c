// Top-level tests of the statistics unit and the trace buffer (the features after release 2.0),
// with both units' reference models (dv/env). One class per included file; a test name carries
// the configuration (stats_<test>_<cfg>, trace_<test>_<cfg>) and must match the one compiled in.
`include "arp_test_stats_base.svh"
`include "arp_test_stats_res.svh"
`include "arp_test_stats_flush.svh"
`include "arp_test_stats_sat.svh"
`include "arp_test_trace_burst.svh"
`include "arp_test_trace_wrap.svh"
`include "arp_test_trace_trig.svh"
`include "arp_test_trace_filter.svh"
`include "arp_test_trace_walk.svh"
`include "arp_test_trace_sec.svh"
`include "arp_test_trace_random.svh"
`include "arp_test_trace_types.svh"
`include "arp_test_trace_fill.svh"
`include "arp_test_trace_cmdroop.svh"

// The test named name; null for any other name or for the name of the other configuration.
function automatic arp_test_base create_obs_test(string name, arp_env env);
  string sfx;
  string base;
  sfx = {"_", CFG_NAME};
  if (name.len() <= sfx.len() || name.substr(name.len() - sfx.len(), name.len() - 1) != sfx)
    return null;
  base = name.substr(0, name.len() - sfx.len() - 1);
  case (base)
    "stats_res": begin
      arp_test_stats_res t;
      t = new(env, name);
      return t;
    end
    "stats_flush": begin
      arp_test_stats_flush t;
      t = new(env, name);
      return t;
    end
    "stats_sat": begin
      arp_test_stats_sat t;
      t = new(env, name);
      return t;
    end
    "trace_burst": begin
      arp_test_trace_burst t;
      t = new(env, name);
      return t;
    end
    "trace_wrap": begin
      arp_test_trace_wrap t;
      t = new(env, name);
      return t;
    end
    "trace_trig": begin
      arp_test_trace_trig t;
      t = new(env, name);
      return t;
    end
    "trace_filter": begin
      arp_test_trace_filter t;
      t = new(env, name);
      return t;
    end
    "trace_walk": begin
      arp_test_trace_walk t;
      t = new(env, name);
      return t;
    end
    "trace_sec": begin
      arp_test_trace_sec t;
      t = new(env, name);
      return t;
    end
    "trace_random": begin
      arp_test_trace_random t;
      t = new(env, name);
      return t;
    end
    "trace_types": begin
      arp_test_trace_types t;
      t = new(env, name);
      return t;
    end
    "trace_fill": begin
      arp_test_trace_fill t;
      t = new(env, name);
      return t;
    end
    "trace_cmdroop": begin
      arp_test_trace_cmdroop t;
      t = new(env, name);
      return t;
    end
    default: return null;
  endcase
endfunction
