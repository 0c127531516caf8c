+incdir+rtl/common
+incdir+dv/formal
rtl/pkg/arp_pkg.sv
rtl/common/arp_sync2.sv
rtl/qch/arp_qch_combiner.sv
dv/formal/fv_qch.sv
dv/formal/tb_fv_qch.sv
