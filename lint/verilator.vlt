// Lint waivers. Each waiver names the file and gives its reason.
`verilator_config

// The packages name every width, bound, encoding and register offset of the specification, and
// the RTL of a configuration does not reference every one: the PLL, DVFS and thermal register
// blocks decode the per-PLL, per-DVFS-domain and per-sensor strides as address bit fields, for
// example, and the register map's software and testbench copies use the strides themselves.
lint_off -rule UNUSEDPARAM -file "rtl/pkg/arp_pkg.sv"
lint_off -rule UNUSEDPARAM -file "rtl/pkg/arp_reg_pkg.sv"

// The assertion macros use each module's asynchronous reset as the disable condition of its
// concurrent assertions, and each reset synchronizer's release acknowledge samples the
// synchronized reset as data in the acknowledging clock (arp_rst_sync); Verilator reports every
// such reset as also used synchronously.
lint_off -rule SYNCASYNCNET

// The register-map helper functions take plain integer indices (callers pass loop variables) and
// the class decoder ignores the byte-lane address bits [1:0] by definition.
lint_off -rule UNUSEDSIGNAL -file "rtl/pkg/arp_reg_pkg.sv"

