// Top-level tests of the wake-up timer and the debug power requests, one class per included
// file, and their selection by name.
`include "arp_test_wkup_base.svh"
`include "arp_test_wkup_oneshot.svh"
`include "arp_test_wkup_periodic.svh"
`include "arp_test_wkup_past.svh"
`include "arp_test_wkup_carry.svh"
`include "arp_test_wkup_sec.svh"
`include "arp_test_wkup_attr.svh"
`include "arp_test_wkup_random.svh"
`include "arp_test_dbg_off.svh"
`include "arp_test_dbg_entry.svh"
`include "arp_test_dbg_swoff.svh"
`include "arp_test_dbg_dyn.svh"
`include "arp_test_dbg_emerg.svh"
`include "arp_test_dbg_cluster.svh"
`include "arp_test_dbg_fault.svh"
`include "arp_test_dbg_fclr.svh"

// The timer or debug test named name; null for any other name.
function automatic arp_test_base create_wkup_test(string name, arp_env env);
  arp_test_wkup_oneshot  t_oneshot;
  arp_test_wkup_periodic t_periodic;
  arp_test_wkup_past     t_past;
  arp_test_wkup_carry    t_carry;
  arp_test_wkup_sec      t_sec;
  arp_test_wkup_attr     t_attr;
  arp_test_wkup_random   t_random;
  arp_test_dbg_off       t_off;
  arp_test_dbg_entry     t_entry;
  arp_test_dbg_swoff     t_swoff;
  arp_test_dbg_dyn       t_dyn;
  arp_test_dbg_emerg     t_emerg;
  arp_test_dbg_cluster   t_cluster;
  arp_test_dbg_fault     t_fault;
  arp_test_dbg_fclr      t_fclr;
  case (name)
    "wkup_oneshot": begin
      t_oneshot = new(env, name);
      return t_oneshot;
    end
    "wkup_periodic": begin
      t_periodic = new(env, name);
      return t_periodic;
    end
    "wkup_past": begin
      t_past = new(env, name);
      return t_past;
    end
    "wkup_carry": begin
      t_carry = new(env, name);
      return t_carry;
    end
    "wkup_sec": begin
      t_sec = new(env, name);
      return t_sec;
    end
    "wkup_attr": begin
      t_attr = new(env, name);
      return t_attr;
    end
    "wkup_random": begin
      t_random = new(env, name);
      return t_random;
    end
    "dbg_off": begin
      t_off = new(env, name);
      return t_off;
    end
    "dbg_entry": begin
      t_entry = new(env, name);
      return t_entry;
    end
    "dbg_swoff": begin
      t_swoff = new(env, name);
      return t_swoff;
    end
    "dbg_dyn": begin
      t_dyn = new(env, name);
      return t_dyn;
    end
    "dbg_emerg": begin
      t_emerg = new(env, name);
      return t_emerg;
    end
    "dbg_cluster": begin
      t_cluster = new(env, name);
      return t_cluster;
    end
    "dbg_fault": begin
      t_fault = new(env, name);
      return t_fault;
    end
    "dbg_fclr": begin
      t_fclr = new(env, name);
      return t_fclr;
    end
    default: return null;
  endcase
endfunction
