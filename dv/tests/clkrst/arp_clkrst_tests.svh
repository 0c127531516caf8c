// Top-level clock and reset tests: gate latency and idle auto-gating, clock and reset order
// around power transitions, divider and source changes while running, a source switch away from
// a PLL that stops, reset sources, staged reset release. One class per included file; a test name
// carries the configuration (clkrst_<test>_phone, clkrst_<test>_bringup) and must match the
// configuration compiled in.
`include "arp_clkrst_base.svh"
`include "arp_test_clk_gate.svh"
`include "arp_test_clk_order.svh"
`include "arp_test_clk_change.svh"
`include "arp_test_clk_stop.svh"
`include "arp_test_rst_sources.svh"
`include "arp_test_rst_stage.svh"
`include "arp_test_rst_sw_on.svh"

// The clock or reset test named name; null for any other name or for the name of the other
// configuration.
function automatic arp_test_base create_clkrst_test(string name, arp_env env);
  arp_test_clk_gate    t_gate;
  arp_test_clk_order   t_order;
  arp_test_clk_change  t_change;
  arp_test_clk_stop    t_stop;
  arp_test_rst_sources t_rst_src;
  arp_test_rst_stage   t_rst_stage;
  arp_test_rst_sw_on   t_rst_sw_on;
  string               base;
  string               sfx;
  sfx = {"_", CFG_NAME};
  if (name.len() <= sfx.len() + 7 || name.substr(
          0, 6
      ) != "clkrst_" || name.substr(
          name.len() - sfx.len(), name.len() - 1
      ) != sfx) begin
    return null;
  end
  base = name.substr(7, name.len() - sfx.len() - 1);
  case (base)
    "gate": begin
      t_gate = new(env, name);
      return t_gate;
    end
    "order": begin
      t_order = new(env, name);
      return t_order;
    end
    "change": begin
      t_change = new(env, name);
      return t_change;
    end
    "stop": begin
      t_stop = new(env, name);
      return t_stop;
    end
    "rstsrc": begin
      t_rst_src = new(env, name);
      return t_rst_src;
    end
    "stage": begin
      t_rst_stage = new(env, name);
      return t_rst_stage;
    end
    "rstswon": begin
      t_rst_sw_on = new(env, name);
      return t_rst_sw_on;
    end
    default: return null;
  endcase
endfunction
