+incdir+rtl/common
+incdir+dv/unit/dep
rtl/pkg/arp_pkg.sv
rtl/dep/arp_dep_matrix.sv
dv/unit/dep/dep_if.sv
dv/unit/dep/dep_tb_pkg.sv
dv/unit/dep/tb_dep_bench.sv
dv/unit/dep/tb_dep_pd24.sv
dv/unit/dep/tb_dep_pd3.sv
