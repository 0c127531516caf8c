-f rtl/arp_pmu.f
dv/models/fakeram7_128x64.sv
rtl/top/arp_pmu_phone.sv
+define+ARP_CFG_PHONE
+incdir+dv/env
+incdir+dv/top
+incdir+dv/tests/clkrst
dv/env/arp_tb_cfg_pkg.sv
dv/env/arp_tb_reg_pkg.sv
dv/env/arp_pdt_probe_pkg.sv
dv/env/arp_en_probe_pkg.sv
dv/env/arp_sys_probe_pkg.sv
dv/env/arp_stats_probe_pkg.sv
dv/env/arp_trace_probe_pkg.sv
dv/env/arp_ram_probe_pkg.sv
dv/env/arp_ord_probe_pkg.sv
dv/env/arp_cm_probe_pkg.sv
dv/env/arp_apb_intf.sv
dv/env/arp_pmu_intf.sv
dv/env/arp_avs_intf.sv
dv/env/arp_env_pkg.sv
dv/top/arp_test_pkg.sv
dv/env/arp_apb_sva.sv
dv/env/arp_pmu_sva.sv
dv/env/arp_dep_sva.sv
dv/env/arp_gclk_mon.sv
dv/env/arp_pdt_sva.sv
dv/env/arp_pdt_hook_probe.sv
dv/env/arp_pdt_dvfs_probe.sv
dv/env/arp_pdt_clk_probe.sv
dv/env/arp_en_probe.sv
dv/env/arp_sys_req_probe.sv
dv/env/arp_sys_dvfs_req_probe.sv
dv/env/arp_stats_probe.sv
dv/env/arp_trace_probe.sv
dv/env/arp_ram_probe.sv
dv/env/arp_ord_probe.sv
dv/top/tb_arp_pmu.sv
