+incdir+rtl/common
+incdir+dv/formal
rtl/regs/arp_irq.sv
dv/formal/fv_irq.sv
dv/formal/tb_fv_irq.sv
