// Top-level verification environment package: transactions, agents and models, pin monitor,
// reference model, scoreboard, coverage and the environment, one class per included file.
package arp_env_pkg;
  import arp_tb_cfg_pkg::*;
  import arp_tb_reg_pkg::*;

  typedef class arp_scoreboard;
  typedef class arp_coverage;
  typedef class arp_pin_monitor;
  typedef class arp_ref_model;
  typedef class arp_ref_cmd_arrival;
  typedef class arp_ref_dep_table;
  typedef class arp_ref_step_timing;
  typedef class arp_ref_dom_states;
  typedef class arp_ref_dep_raise;
  typedef class arp_ref_transitions;
  typedef class arp_ref_settle;
  typedef class arp_ref_events;
  typedef class arp_ref_reads;
  typedef class arp_ref_dyn_target;
  typedef class arp_ref_evt_bits;
  typedef class arp_ref_devch_to;
  typedef class arp_ref_unit_irq;
  typedef class arp_ref_fclr;
  typedef class arp_en_model;
  typedef class arp_ref_cluster;
  typedef class arp_ref_wkup;
  typedef class arp_ref_dbg;
  typedef class arp_ref_sys;
  typedef class arp_cl_cov;
  typedef class arp_env;

  `include "arp_apb_txn.svh"
  `include "arp_apb_master.svh"
  `include "arp_qch_dev.svh"
  `include "arp_pch_dev.svh"
  `include "arp_sw_seg.svh"
  `include "arp_pll_model.svh"
  `include "arp_vreg_model.svh"
  `include "arp_rosc_model.svh"
  `include "arp_busy_model.svh"
  `include "arp_ts_model.svh"
  `include "arp_pmu_driver.svh"
  `include "arp_reg_model.svh"
  `include "arp_dom_record.svh"
  `include "arp_coverage.svh"
  `include "arp_dom_hyp.svh"
  `include "arp_irq_src.svh"
  `include "arp_wake_model.svh"
  `include "arp_ref_cmd_arrival.svh"
  `include "arp_ref_dep_table.svh"
  `include "arp_ref_step_timing.svh"
  `include "arp_ref_dom_states.svh"
  `include "arp_ref_dep_raise.svh"
  `include "arp_ref_transitions.svh"
  `include "arp_ref_settle.svh"
  `include "arp_ref_events.svh"
  `include "arp_ref_reads.svh"
  `include "arp_ref_dyn_target.svh"
  `include "arp_ref_evt_bits.svh"
  `include "arp_ref_devch_to.svh"
  `include "arp_ref_unit_irq.svh"
  `include "arp_ref_fclr.svh"
  `include "arp_ref_cluster.svh"
  `include "arp_ref_wkup.svh"
  `include "arp_ref_sys.svh"
  `include "arp_ref_model.svh"
  `include "arp_cl_cov.svh"
  `include "arp_pin_monitor.svh"
  `include "arp_ref_dbg.svh"
  `include "arp_scoreboard.svh"
  `include "arp_sec_irq.svh"
  `include "arp_sec_access.svh"
  `include "arp_avs_cov.svh"
  `include "arp_avs_base_src.svh"
  `include "arp_avs_ref.svh"
  `include "arp_gov_ref.svh"
  `include "arp_avs_env.svh"
  `include "arp_en_cov.svh"
  `include "arp_en_thr.svh"
  `include "arp_en_model.svh"
  `include "arp_stats_model.svh"
  `include "arp_trace_model.svh"
  `include "arp_env.svh"
endpackage
