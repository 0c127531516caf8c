+incdir+rtl/common
+incdir+dv/formal
rtl/common/arp_sync2.sv
rtl/common/arp_hs_cdc.sv
dv/formal/fv_hs_cdc.sv
dv/formal/tb_fv_hs_cdc.sv
