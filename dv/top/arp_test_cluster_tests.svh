// Top-level tests of last-man-down cluster idle, one class per included file, and their
// selection by name.
`include "arp_test_cluster_base.svh"
`include "arp_test_cluster_abort_base.svh"
`include "arp_test_cluster_idle.svh"
`include "arp_test_cluster_devch.svh"
`include "arp_test_cluster_stage.svh"
`include "arp_test_cluster_past.svh"
`include "arp_test_cluster_two.svh"
`include "arp_test_cluster_cfg.svh"
`include "arp_test_cluster_random.svh"
`include "arp_test_cluster_lat.svh"
`include "arp_test_cluster_fault.svh"
`include "arp_test_cluster_restart.svh"
`include "arp_test_cluster_share_en.svh"

// The cluster test named name; null for any other name.
function automatic arp_test_base create_cluster_test(string name, arp_env env);
  arp_test_cluster_idle     t_idle;
  arp_test_cluster_devch    t_devch;
  arp_test_cluster_stage    t_stage;
  arp_test_cluster_past     t_past;
  arp_test_cluster_two      t_two;
  arp_test_cluster_cfg      t_cfg;
  arp_test_cluster_random   t_random;
  arp_test_cluster_lat      t_lat;
  arp_test_cluster_fault    t_fault;
  arp_test_cluster_restart  t_restart;
  arp_test_cluster_share_en t_share_en;
  case (name)
    "cluster_idle": begin
      t_idle = new(env);
      return t_idle;
    end
    "cluster_devch": begin
      t_devch = new(env);
      return t_devch;
    end
    "cluster_stage": begin
      t_stage = new(env);
      return t_stage;
    end
    "cluster_past": begin
      t_past = new(env);
      return t_past;
    end
    "cluster_two": begin
      t_two = new(env);
      return t_two;
    end
    "cluster_cfg": begin
      t_cfg = new(env);
      return t_cfg;
    end
    "cluster_random": begin
      t_random = new(env);
      return t_random;
    end
    "cluster_lat": begin
      t_lat = new(env);
      return t_lat;
    end
    "cluster_fault": begin
      t_fault = new(env);
      return t_fault;
    end
    "cluster_restart": begin
      t_restart = new(env);
      return t_restart;
    end
    "cluster_share_en": begin
      t_share_en = new(env);
      return t_share_en;
    end
    default: return null;
  endcase
endfunction
