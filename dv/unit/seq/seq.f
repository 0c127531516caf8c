+incdir+rtl/common
+incdir+dv/unit/seq
rtl/pkg/arp_pkg.sv
rtl/common/arp_sync2.sv
rtl/seq/arp_seq_timer.sv
rtl/seq/arp_seq_chain.sv
rtl/seq/arp_seq_steps.sv
rtl/seq/arp_seq_ctrl.sv
rtl/seq/arp_seq_wait.sv
rtl/seq/arp_seq_order.sv
rtl/seq/arp_pd_seq.sv
dv/unit/seq/seq_if.sv
dv/unit/seq/seq_tb_pkg.sv
dv/unit/seq/tb_seq_bench.sv
dv/unit/seq/tb_seq_4x2.sv
dv/unit/seq/tb_seq_2x1.sv
