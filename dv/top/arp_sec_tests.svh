// Top-level tests of the security split, one class per included file, and their selection by
// name.
`include "arp_test_sec_base.svh"
`include "arp_test_sec_map.svh"
`include "arp_test_sec_viol.svh"
`include "arp_test_sec_lock.svh"
`include "arp_test_sec_posted.svh"
`include "arp_test_sec_attr.svh"
`include "arp_test_sec_irq.svh"
`include "arp_test_sec_random.svh"
`include "arp_test_sec_pop.svh"
`include "arp_test_sec_src_dvfs.svh"
`include "arp_test_sec_src_sys.svh"

// The security test named name; null for any other name.
function automatic arp_test_base create_sec_test(string name, arp_env env);
  arp_test_sec_map    t_map;
  arp_test_sec_viol   t_viol;
  arp_test_sec_lock   t_lock;
  arp_test_sec_posted t_posted;
  arp_test_sec_attr   t_attr;
  arp_test_sec_irq    t_irq;
  arp_test_sec_random t_random;
  arp_test_sec_pop    t_pop;
  case (name)
    "sec_map": begin
      t_map = new(env);
      return t_map;
    end
    "sec_viol": begin
      t_viol = new(env);
      return t_viol;
    end
    "sec_lock": begin
      t_lock = new(env);
      return t_lock;
    end
    "sec_posted": begin
      t_posted = new(env);
      return t_posted;
    end
    "sec_attr": begin
      t_attr = new(env);
      return t_attr;
    end
    "sec_irq": begin
      t_irq = new(env);
      return t_irq;
    end
    "sec_random": begin
      t_random = new(env);
      return t_random;
    end
    "sec_pop": begin
      t_pop = new(env);
      return t_pop;
    end
    "sec_src_dvfs": begin
      arp_test_sec_src_dvfs t;
      t = new(env);
      return t;
    end
    "sec_src_sys": begin
      arp_test_sec_src_sys t;
      t = new(env);
      return t;
    end
    default: return null;
  endcase
endfunction
