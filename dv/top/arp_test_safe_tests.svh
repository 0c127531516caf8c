// Top-level tests of the features after release 2.0 that guard the port and the clocks: the
// full-queue stall bound and the droop throttle, one class per included file, and their
// selection by name.
`include "arp_test_qbound_hold.svh"
`include "arp_test_droop_ratio.svh"
`include "arp_test_droop_short.svh"
`include "arp_test_droop_change.svh"
`include "arp_test_droop_mix.svh"
`include "arp_test_droop_div.svh"
`include "arp_test_droop_vstep.svh"
`include "arp_test_droop_fb.svh"

// The stall bound or throttle test named name; null for any other name.
function automatic arp_test_base create_safe_test(string name, arp_env env);
  arp_test_qbound_hold  t_qbound_hold;
  arp_test_droop_ratio  t_droop_ratio;
  arp_test_droop_short  t_droop_short;
  arp_test_droop_change t_droop_change;
  arp_test_droop_div    t_droop_div;
  arp_test_droop_vstep  t_droop_vstep;
  arp_test_droop_fb     t_droop_fb;
  case (name)
    "qbound_hold": begin
      t_qbound_hold = new(env, name);
      return t_qbound_hold;
    end
    "droop_ratio": begin
      t_droop_ratio = new(env, name);
      return t_droop_ratio;
    end
    "droop_short": begin
      t_droop_short = new(env, name);
      return t_droop_short;
    end
    "droop_change": begin
      t_droop_change = new(env, name);
      return t_droop_change;
    end
    "droop_div": begin
      t_droop_div = new(env, name);
      return t_droop_div;
    end
    "droop_vstep": begin
      t_droop_vstep = new(env, name);
      return t_droop_vstep;
    end
    "droop_fb": begin
      t_droop_fb = new(env, name);
      return t_droop_fb;
    end
    default: return null;
  endcase
endfunction
