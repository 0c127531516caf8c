+incdir+rtl/common
+incdir+dv/formal
rtl/pkg/arp_pkg.sv
rtl/stats/arp_stats_pkg.sv
rtl/stats/arp_stats_pend.sv
rtl/stats/arp_stats_sched.sv
dv/formal/fv_stats_pend.sv
dv/formal/tb_fv_stats_pend.sv
