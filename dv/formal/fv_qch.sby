# Q-Channel combiner, 4 ports of which 3 present (mask 4'b1011): controller and bridge Q-Channel
# rules assumed, the combiner's rules proved unbounded (abc pdr); covers reached by bounded
# search (smtbmc, depth below).
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL arp_pkg.sv arp_sync2.sv arp_qch_combiner.sv fv_qch.sv --top fv_qch
prep -top fv_qch

[files]
../../rtl/common/arp_assert.svh
../../rtl/pkg/arp_pkg.sv
../../rtl/common/arp_sync2.sv
../../rtl/qch/arp_qch_combiner.sv
fv_prop.svh
fv_qch.sv
