+incdir+rtl/common
rtl/pkg/arp_pkg.sv
rtl/pkg/arp_reg_pkg.sv
rtl/pkg/arp_topo_pkg.sv
rtl/common/arp_sync2.sv
rtl/common/arp_rst_sync.sv
rtl/common/arp_pulse_sync.sv
rtl/common/arp_hs_cdc.sv
rtl/common/arp_async_fifo.sv
rtl/common/arp_clk_gate.sv
rtl/common/arp_clk_mux.sv
rtl/common/arp_sub_rsp.sv
rtl/pll/arp_pll_fsm.sv
rtl/pll/arp_pll_mgr.sv
rtl/pll/arp_pll_regs.sv
rtl/dvfs/arp_droop.sv
rtl/clkmon/arp_clk_mon.sv
rtl/clkmon/arp_clkmon_regs.sv
rtl/dvfs/arp_dvfs.sv
rtl/dvfs/arp_dvfs_regs.sv
rtl/dvfs/arp_avs.sv
rtl/dvfs/arp_avs_regs.sv
rtl/dvfs/arp_dvfs_gov.sv
rtl/dvfs/arp_dvfs_req_merge.sv
rtl/dvfs/arp_dvfs_gov_regs.sv
rtl/thermal/arp_ts_sampler.sv
rtl/thermal/arp_ts_filter.sv
rtl/thermal/arp_emg_seq.sv
rtl/thermal/arp_thermal.sv
rtl/thermal/arp_therm_regs.sv
rtl/regs/arp_apb_if.sv
rtl/regs/arp_reg_dispatch.sv
rtl/regs/arp_reg_rdmux.sv
rtl/regs/arp_irq.sv
rtl/regs/arp_reg_access.sv
rtl/regs/arp_regs_sec.sv
rtl/regs/arp_regs_glb.sv
rtl/regs/arp_regs_pd.sv
rtl/regs/arp_regs_clkrst.sv
rtl/regs/arp_regs.sv
rtl/policy/arp_pd_policy_pkg.sv
rtl/policy/arp_pd_queue.sv
rtl/policy/arp_pd_dyn.sv
rtl/policy/arp_pd_tgt.sv
rtl/policy/arp_pd_start.sv
rtl/policy/arp_pd_fsm.sv
rtl/policy/arp_pd_sts.sv
rtl/policy/arp_pd_policy.sv
rtl/devch/arp_devch_slot.sv
rtl/devch/arp_devch.sv
rtl/qch/arp_qch_combiner.sv
rtl/dep/arp_dep_matrix.sv
rtl/seq/arp_seq_timer.sv
rtl/seq/arp_seq_chain.sv
rtl/seq/arp_seq_steps.sv
rtl/seq/arp_seq_ctrl.sv
rtl/seq/arp_seq_wait.sv
rtl/seq/arp_seq_order.sv
rtl/seq/arp_pd_seq.sv
rtl/inrush/arp_inrush_arb.sv
rtl/clk/arp_clk_chan.sv
rtl/clk/arp_clk_ctrl.sv
rtl/clk/arp_clk_div.sv
rtl/clk/arp_clk_gen.sv
rtl/rst/arp_rst_ctrl.sv
rtl/cluster/arp_cluster.sv
rtl/cluster/arp_cluster_regs.sv
rtl/energy/arp_energy_wupd.sv
rtl/energy/arp_energy_acc.sv
rtl/energy/arp_energy_thr.sv
rtl/energy/arp_energy_regs.sv
rtl/energy/arp_energy.sv
rtl/wkup/arp_wkup_timer.sv
rtl/wkup/arp_wkup_regs.sv
rtl/sys/arp_sys_regs.sv
rtl/sys/arp_sys_state.sv
rtl/dbg/arp_dbg.sv
rtl/top/arp_pmu_top.sv
