# OpenROAD flow settings: Bring-up configuration, whole block: synthesis and timing
# (make synth CONFIG=bringup), and the layout of the whole block.
export DESIGN_NAME     = arp_pmu_bringup
export DESIGN_NICKNAME = arp_pmu_bringup
export PLATFORM        = asap7
export VERILOG_FILES   = $(shell sed -e '/^+incdir/d' -e 's|^-f .*||' \
                           $(PROJECT_ROOT)/rtl/arp_pmu.f | sed 's|^|$(PROJECT_ROOT)/|') \
                         $(PROJECT_ROOT)/rtl/top/arp_pmu_bringup.sv
export VERILOG_INCLUDE_DIRS = $(PROJECT_ROOT)/rtl/common
export SDC_FILE        = $(PROJECT_ROOT)/syn/constraints.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS      = -noabc
export ADDER_MAP_FILE  =
export CORNER          = WC
export CORNERS         = WC BC
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
# RAM macros: the trace buffer's fakeram7_128x64, one tile (128 x 64); a black box with its
# Liberty timing in synthesis, placed and routed from its LEF by the layout
export ADDITIONAL_LEFS = $(FLOW_HOME)/platforms/asap7/lef/fakeram7_128x64.lef
export ADDITIONAL_LIBS = $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram7_128x64.lib
export MACRO_PLACE_HALO = 2 2
export CORE_UTILIZATION = 40
export PLACE_DENSITY   = 0.55
# Layout (make pnr). Hold repair (clock tree and global routing stages) aims 20 ps above zero,
# a margin for the parasitics of detailed routing, which no later stage repairs; the final
# timing of every corner is syn/sta_final.tcl's, so the flow's per-stage metric reports are
# skipped (each took minutes on this design).
export HOLD_SLACK_MARGIN   = 20
export SKIP_REPORT_METRICS = 1
