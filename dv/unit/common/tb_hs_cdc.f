+incdir+rtl/common
+incdir+dv/unit/common
rtl/pkg/arp_pkg.sv
rtl/common/arp_sync2.sv
rtl/common/arp_hs_cdc.sv
dv/unit/common/tb_src_clk_if.sv
dv/unit/common/tb_hs_if.sv
dv/unit/common/tb_util_pkg.sv
dv/unit/common/tb_hs_pkg.sv
dv/unit/common/tb_hs_bench.sv
dv/unit/common/tb_hs_cdc.sv
