+incdir+rtl/common
+incdir+dv/unit/inrush
rtl/pkg/arp_pkg.sv
rtl/inrush/arp_inrush_arb.sv
dv/unit/inrush/inr_if.sv
dv/unit/inrush/inr_tb_pkg.sv
dv/unit/inrush/tb_inr_bench.sv
dv/unit/inrush/tb_inr_pd24.sv
dv/unit/inrush/tb_inr_pd3.sv
