+incdir+rtl/common
+incdir+dv/formal
rtl/pkg/arp_pkg.sv
rtl/common/arp_sync2.sv
rtl/sys/arp_sys_state.sv
dv/formal/fv_sys_state.sv
dv/formal/tb_fv_sys_state.sv
