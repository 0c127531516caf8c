# Equivalence of mutant M28 (a deliberate test bug of the mutant table) with the reset controller,
# by eqy: the mutated hold default ('0 instead of hold_q) is used only when no cause is present and
# the hold count is already zero, so the next-state function of the hold count is unchanged.
# {root} and {gate} are filled by the runner (gate: the mutated copy's file, same module name).
[gold]
read_slang -D SYNTHESIS -I {root}/rtl/common {root}/rtl/pkg/arp_pkg.sv {root}/rtl/common/arp_sync2.sv {root}/rtl/common/arp_rst_sync.sv {root}/rtl/rst/arp_rst_ctrl.sv --top arp_rst_ctrl
prep -top arp_rst_ctrl

[gate]
read_slang -D SYNTHESIS -I {root}/rtl/common {root}/rtl/pkg/arp_pkg.sv {root}/rtl/common/arp_sync2.sv {root}/rtl/common/arp_rst_sync.sv {gate} --top arp_rst_ctrl
prep -top arp_rst_ctrl

[strategy sat]
use sat
depth 5
