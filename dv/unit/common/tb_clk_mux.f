+incdir+rtl/common
+incdir+dv/unit/common
rtl/pkg/arp_pkg.sv
rtl/common/arp_sync2.sv
rtl/common/arp_clk_mux.sv
dv/unit/common/tb_src_clk_if.sv
dv/unit/common/tb_mux_if.sv
dv/unit/common/tb_util_pkg.sv
dv/unit/common/tb_mux_pkg.sv
dv/unit/common/tb_mux_bench.sv
dv/unit/common/tb_clk_mux.sv
