+incdir+rtl/common
+incdir+dv/unit/sys
rtl/pkg/arp_pkg.sv
rtl/common/arp_sync2.sv
rtl/sys/arp_sys_state.sv
dv/unit/sys/sys_if.sv
dv/unit/sys/sys_pd_beh.sv
dv/unit/sys/sys_tb_pkg.sv
dv/unit/sys/tb_sys_bench.sv
dv/unit/sys/tb_sys_pd3.sv
dv/unit/sys/tb_sys_pd24.sv
