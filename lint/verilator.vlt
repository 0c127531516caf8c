// Lint waivers. Each waiver names the file and gives its reason.
`verilator_config

// The packages define every named width, bound and encoding of the project, including those of
// the PLL, DVFS and thermal interfaces whose units are not yet built; not every constant is
// referenced in every configuration.
lint_off -rule UNUSEDPARAM -file "rtl/pkg/arp_pkg.sv"
lint_off -rule UNUSEDPARAM -file "rtl/pkg/arp_reg_pkg.sv"

// The assertion macros use each module's asynchronous reset as the disable condition of its
// concurrent assertions; Verilator reports every such reset as also used synchronously.
lint_off -rule SYNCASYNCNET

// The register-map helper functions take plain integer indices (callers pass loop variables) and
// the class decoder ignores the byte-lane address bits [1:0] by definition.
lint_off -rule UNUSEDSIGNAL -file "rtl/pkg/arp_reg_pkg.sv"
