Arroyo-PMU specification
========================

Power, clock and reset management subsystem for phone application processors: 24 power domains
with logic and memory retention, LPI P-Channel and Q-Channel device ports, a dependency matrix,
power-switch sequencers with a shared inrush arbiter, 64 gated clocks with glitch-free muxes and
dividers, eight PLLs, four DVFS domains, thermal management, 32 reset domains and an APB4 register
port.

.. toctree::
   :maxdepth: 2

   architecture
   sequences
   units_power
   units_clock_reset
   units_pll_dvfs_thermal
   uarch_thermal
   uarch_pll
   uarch_dvfs
   uarch_avs
   units_energy
   units_wkup
   units_sys_state
   units_dbg
   units_after_2_0
   units_stats
   units_trace
   units_qbound
   units_clkmon
   units_droop
   common
   registers
   integration
   synthesis
   testplan
   testplan_power
   testplan_units_cdc
   testplan_units_power
   testplan_clkrst
   testplan_pll_dvfs_thermal
   testplan_security
   testplan_avs_gov
   testplan_energy
   testplan_cluster
   testplan_wkup_dbg
   testplan_obs
   testplan_sys
   testplan_safe
   testplan_formal
   testplan_coverage
   testplan_mutants
