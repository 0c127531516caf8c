+incdir+rtl/common
+incdir+dv/unit/wkup
rtl/pkg/arp_pkg.sv
rtl/pkg/arp_reg_pkg.sv
rtl/common/arp_sub_rsp.sv
rtl/wkup/arp_wkup_timer.sv
rtl/wkup/arp_wkup_regs.sv
dv/unit/wkup/wkup_if.sv
dv/unit/wkup/wkup_tb_pkg.sv
dv/unit/wkup/tb_wkup_bench.sv
dv/unit/wkup/tb_wkup_c2.sv
dv/unit/wkup/tb_wkup_c4.sv
