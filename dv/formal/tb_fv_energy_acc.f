+incdir+rtl/common
+incdir+dv/formal
rtl/pkg/arp_pkg.sv
rtl/energy/arp_energy_acc.sv
dv/formal/fv_energy_acc.sv
dv/formal/tb_fv_energy_acc.sv
