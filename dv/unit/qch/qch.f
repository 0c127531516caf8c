+incdir+rtl/common
+incdir+dv/unit/qch
rtl/pkg/arp_pkg.sv
rtl/common/arp_sync2.sv
rtl/qch/arp_qch_combiner.sv
dv/unit/qch/qch_if.sv
dv/unit/qch/qch_tb_pkg.sv
dv/unit/qch/tb_qch_bench.sv
dv/unit/qch/tb_qch_p4m2.sv
dv/unit/qch/tb_qch_p4m3.sv
dv/unit/qch/tb_qch_p4m4.sv
dv/unit/qch/tb_qch_p24m3.sv
