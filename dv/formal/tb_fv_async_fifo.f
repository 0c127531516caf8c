+incdir+rtl/common
+incdir+dv/formal
rtl/common/arp_sync2.sv
rtl/common/arp_async_fifo.sv
dv/formal/fv_async_fifo.sv
dv/formal/tb_fv_async_fifo.sv
