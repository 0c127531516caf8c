+incdir+rtl/common
+incdir+dv/formal
rtl/pkg/arp_pkg.sv
rtl/inrush/arp_inrush_arb.sv
dv/formal/fv_inrush.sv
dv/formal/tb_fv_inrush.sv
