+incdir+rtl/common
+incdir+dv/unit/common
rtl/pkg/arp_pkg.sv
rtl/common/arp_sync2.sv
rtl/common/arp_async_fifo.sv
dv/unit/common/tb_src_clk_if.sv
dv/unit/common/tb_fifo_if.sv
dv/unit/common/tb_util_pkg.sv
dv/unit/common/tb_fifo_pkg.sv
dv/unit/common/tb_fifo_bench.sv
dv/unit/common/tb_async_fifo.sv
