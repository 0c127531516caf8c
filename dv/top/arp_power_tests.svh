// Top-level power-path tests (dynamic mode, wake latency, the requirements' power corner cases,
// device channel timeout, slot types, staged reset release across power domains, the fault
// clear after the device exit, the fault clear's interrupts and busy), one class per included
// file, and their selection by name.
`include "arp_test_dyn_base.svh"
`include "arp_test_wakelat.svh"
`include "arp_test_dyn_act.svh"
`include "arp_test_dyn_wake.svh"
`include "arp_test_dyn_dep.svh"
`include "arp_test_dyn_deny.svh"
`include "arp_test_dyn_switch.svh"
`include "arp_test_wakeacc.svh"
`include "arp_test_deprepro.svh"
`include "arp_test_slot3.svh"
`include "arp_test_devto.svh"
`include "arp_test_rststage_pd.svh"
`include "arp_test_faultexit.svh"
`include "arp_test_fclr.svh"
`include "arp_test_fclr_busy.svh"
`include "arp_test_abort_sweep.svh"

// The power-path test named name; null for any other name.
function automatic arp_test_base create_power_test(string name, arp_env env);
  arp_test_wakelat     t_wakelat;
  arp_test_dyn_act     t_dyn_act;
  arp_test_dyn_wake    t_dyn_wake;
  arp_test_dyn_dep     t_dyn_dep;
  arp_test_dyn_deny    t_dyn_deny;
  arp_test_dyn_switch  t_dyn_switch;
  arp_test_wakeacc     t_wakeacc;
  arp_test_deprepro    t_deprepro;
  arp_test_slot3       t_slot3;
  arp_test_devto       t_devto;
  arp_test_rststage_pd t_rststage_pd;
  arp_test_faultexit   t_faultexit;
  arp_test_abort_sweep t_abort_sweep;
  case (name)
    "abort_sweep": begin
      t_abort_sweep = new(env);
      return t_abort_sweep;
    end
    "wakelat": begin
      t_wakelat = new(env);
      return t_wakelat;
    end
    "dyn_act": begin
      t_dyn_act = new(env);
      return t_dyn_act;
    end
    "dyn_wake": begin
      t_dyn_wake = new(env);
      return t_dyn_wake;
    end
    "dyn_dep": begin
      t_dyn_dep = new(env);
      return t_dyn_dep;
    end
    "dyn_deny": begin
      t_dyn_deny = new(env);
      return t_dyn_deny;
    end
    "dyn_switch": begin
      t_dyn_switch = new(env);
      return t_dyn_switch;
    end
    "wakeacc": begin
      t_wakeacc = new(env);
      return t_wakeacc;
    end
    "deprepro": begin
      t_deprepro = new(env);
      return t_deprepro;
    end
    "slot3": begin
      t_slot3 = new(env);
      return t_slot3;
    end
    "devto": begin
      t_devto = new(env);
      return t_devto;
    end
    "rststage_pd": begin
      t_rststage_pd = new(env);
      return t_rststage_pd;
    end
    "faultexit": begin
      t_faultexit = new(env);
      return t_faultexit;
    end
    "fclr": begin
      arp_test_fclr t;
      t = new(env);
      return t;
    end
    "fclr_busy_to", "fclr_busy_exit": begin
      arp_test_fclr_busy t;
      t = new(env, name);
      return t;
    end
    default: return null;
  endcase
endfunction
