+incdir+rtl/common
+incdir+dv/formal
rtl/pkg/arp_pkg.sv
rtl/seq/arp_seq_timer.sv
dv/formal/fv_seq_timer.sv
dv/formal/tb_fv_seq_timer.sv
