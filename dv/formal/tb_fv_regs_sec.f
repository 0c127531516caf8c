+incdir+rtl/common
+incdir+dv/formal
rtl/pkg/arp_pkg.sv
rtl/pkg/arp_reg_pkg.sv
rtl/regs/arp_regs_sec.sv
dv/formal/fv_regs_sec.sv
dv/formal/tb_fv_regs_sec.sv
