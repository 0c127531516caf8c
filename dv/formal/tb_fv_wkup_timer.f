+incdir+rtl/common
+incdir+dv/formal
rtl/pkg/arp_pkg.sv
rtl/wkup/arp_wkup_timer.sv
dv/formal/fv_wkup_timer.sv
dv/formal/tb_fv_wkup_timer.sv
