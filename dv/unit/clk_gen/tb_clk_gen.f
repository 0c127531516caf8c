+incdir+rtl/common
+incdir+dv/unit/common
+incdir+dv/unit/clk_gen
rtl/pkg/arp_pkg.sv
rtl/common/arp_sync2.sv
rtl/common/arp_rst_sync.sv
rtl/common/arp_pulse_sync.sv
rtl/common/arp_hs_cdc.sv
rtl/common/arp_async_fifo.sv
rtl/common/arp_clk_gate.sv
rtl/common/arp_clk_mux.sv
rtl/clk/arp_clk_div.sv
rtl/clk/arp_clk_gen.sv
dv/unit/common/tb_src_clk_if.sv
dv/unit/common/tb_util_pkg.sv
dv/unit/clk_gen/tb_cg_if.sv
dv/unit/clk_gen/tb_cg_pkg.sv
dv/unit/clk_gen/tb_cg_bench.sv
dv/unit/clk_gen/tb_clk_gen.sv
