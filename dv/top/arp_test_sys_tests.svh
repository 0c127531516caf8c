// Top-level tests of the system power-state controller, one class per included file, and their
// selection by name.
`include "arp_test_sys_base.svh"
`include "arp_test_sys_moves.svh"
`include "arp_test_sys_sleep.svh"
`include "arp_test_sys_race.svh"
`include "arp_test_sys_partial.svh"
`include "arp_test_sys_wakelat.svh"
`include "arp_test_sys_inrush.svh"
`include "arp_test_sys_random.svh"
`include "arp_test_sys_redeny.svh"
`include "arp_test_sys_cut.svh"
`include "arp_test_sys_dvfs.svh"
`include "arp_test_sys_fault.svh"
`include "arp_test_sys_emerg.svh"
`include "arp_test_sys_nswake.svh"
`include "arp_test_sys_dvfsreq.svh"
`include "arp_test_sys_mix_random.svh"

// The system state test named name; null for any other name.
function automatic arp_test_base create_sys_test(string name, arp_env env);
  arp_test_sys_moves   t_moves;
  arp_test_sys_sleep   t_sleep;
  arp_test_sys_race    t_race;
  arp_test_sys_partial t_partial;
  arp_test_sys_wakelat t_wakelat;
  arp_test_sys_inrush  t_inrush;
  arp_test_sys_random  t_random;
  arp_test_sys_redeny  t_redeny;
  arp_test_sys_cut     t_cut;
  arp_test_sys_dvfs    t_dvfs;
  arp_test_sys_fault   t_fault;
  arp_test_sys_emerg   t_emerg;
  arp_test_sys_nswake  t_nswake;
  arp_test_sys_dvfsreq t_dvfsreq;
  case (name)
    "sys_moves": begin
      t_moves = new(env);
      return t_moves;
    end
    "sys_sleep": begin
      t_sleep = new(env);
      return t_sleep;
    end
    "sys_race": begin
      t_race = new(env);
      return t_race;
    end
    "sys_partial": begin
      t_partial = new(env);
      return t_partial;
    end
    "sys_wakelat": begin
      t_wakelat = new(env);
      return t_wakelat;
    end
    "sys_inrush": begin
      t_inrush = new(env);
      return t_inrush;
    end
    "sys_random": begin
      t_random = new(env);
      return t_random;
    end
    "sys_redeny": begin
      t_redeny = new(env);
      return t_redeny;
    end
    "sys_cut": begin
      t_cut = new(env);
      return t_cut;
    end
    "sys_dvfs": begin
      t_dvfs = new(env);
      return t_dvfs;
    end
    "sys_fault": begin
      t_fault = new(env);
      return t_fault;
    end
    "sys_emerg": begin
      t_emerg = new(env);
      return t_emerg;
    end
    "sys_nswake": begin
      t_nswake = new(env);
      return t_nswake;
    end
    "sys_dvfsreq": begin
      t_dvfsreq = new(env);
      return t_dvfsreq;
    end
    "sys_mix_random": begin
      arp_test_sys_mix_random t_mix;
      t_mix = new(env);
      return t_mix;
    end
    default: return null;
  endcase
endfunction
